# Stateful stage reference model self-test, at full size and at the narrow
# timestamp size

SFU_MODEL_SEED ?= 1
SFU_MODEL_LIST := dv/tb_sfu/sfu_model.f
SFU_MODEL_SIZES := full narrow
sfu_model_defines_full :=
sfu_model_defines_narrow := +define+DEM_SFU_TS_NARROW

SFU_MODEL_SIM_TARGETS := $(addprefix sfu-model-sim-,$(SFU_MODEL_SIZES))
SFU_MODEL_VLT_TARGETS := $(addprefix sfu-model-vlt-,$(SFU_MODEL_SIZES))

.PHONY: $(SFU_MODEL_SIM_TARGETS) $(SFU_MODEL_VLT_TARGETS)

# A run passes only with the self-test's pass line in its log
sfu_model_passed = grep -q '^dem_sfu_model_selftest: passed$$' $(1) || { \
  echo "FAIL stateful stage model self-test: no pass line in $(1)"; exit 1; }

$(SFU_MODEL_SIM_TARGETS): sfu-model-sim-%:
	@$(call sim_run,sfu_model_$*,$(SFU_MODEL_LIST),dem_sfu_model_selftest,$(SFU_MODEL_SEED),,$(sfu_model_defines_$*))
	@$(call sfu_model_passed,$(BUILD)/sim/sfu_model_$*/run.log)

$(SFU_MODEL_VLT_TARGETS): sfu-model-vlt-%:
	@$(call vlt_run,sfu_model_$*,$(SFU_MODEL_LIST),dem_sfu_model_selftest,$(SFU_MODEL_SEED),,$(sfu_model_defines_$*))
	@$(call sfu_model_passed,$(BUILD)/vlt/sfu_model_$*/run.log)

TEST_TARGETS += $(SFU_MODEL_SIM_TARGETS) $(SFU_MODEL_VLT_TARGETS)
