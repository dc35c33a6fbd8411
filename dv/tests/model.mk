# Reference model self-test, with the occupancy reached at full size

MODEL_BUILDS := flow host
MODEL_SEED ?= 1
MODEL_SOURCES := dv/tb/dem_tb_pkg.sv dv/tb/dem_model.sv dv/tb/dem_scoreboard.sv \
  dv/tb/dem_model_selftest.sv
MODEL_ARGS = +seed=$(MODEL_SEED) +occupancy +vectors=dv/tests/cases/hash_vectors_$*.txt

MODEL_SIM_TARGETS := $(addprefix model-sim-,$(MODEL_BUILDS))
MODEL_VLT_TARGETS := $(addprefix model-vlt-,$(MODEL_BUILDS))

.PHONY: $(MODEL_SIM_TARGETS) $(MODEL_VLT_TARGETS)

# The self-test needs only the include folders and the testbench package
$(BUILD)/model/selftest_%.f: $(MODEL_SOURCES) dv/tests/model.mk
	@mkdir -p $(dir $@)
	@printf '%s\n' +incdir+rtl/include +incdir+rtl/include/$* +incdir+dv/tb \
	  dv/tb/dem_tb_pkg.sv dv/tb/dem_model_selftest.sv > $@

# A run passes only with the self-test's pass line in its log
model_passed = grep -q '^dem_model_selftest: passed$$' $(1) || { \
  echo "FAIL model self-test: no pass line in $(1)"; exit 1; }

$(MODEL_SIM_TARGETS): model-sim-%: $(BUILD)/model/selftest_%.f
	@$(call sim_run,model_$*,$<,dem_model_selftest,$(MODEL_SEED),$(MODEL_ARGS))
	@$(call model_passed,$(BUILD)/sim/model_$*/run.log)

$(MODEL_VLT_TARGETS): model-vlt-%: $(BUILD)/model/selftest_%.f
	@$(call vlt_run,model_$*,$<,dem_model_selftest,$(MODEL_SEED),$(MODEL_ARGS))
	@$(call model_passed,$(BUILD)/vlt/model_$*/run.log)

TEST_TARGETS += $(MODEL_SIM_TARGETS) $(MODEL_VLT_TARGETS)
