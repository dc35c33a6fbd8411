# Meter pipeline testbench, at the full, formal and narrow timestamp sizes

SFU_MTR_LIST := dv/tb_sfu_mtr/tb_sfu_mtr.f
SFU_MTR_TOP := tb_sfu_mtr
SFU_MTR_SIZES := full formal narrow
SFU_MTR_SEEDS := 1 2 3
SFU_MTR_RANDOM_SEEDS := 1 2

sfu_mtr_defines_full :=
sfu_mtr_defines_formal := +define+DEM_SIZE_FORMAL
sfu_mtr_defines_narrow := +define+DEM_SIZE_LAYOUT +define+DEM_SFU_TS_NARROW

# Run names are SIZE-SEED
sfu_mtr_size = $(word 1,$(subst -, ,$(1)))
sfu_mtr_seed = $(word 2,$(subst -, ,$(1)))
sfu_mtr_runs = $(foreach size,$(1),$(foreach seed,$(2),$(size)-$(seed)))

# A run passes only if the testbench printed its pass line
sfu_mtr_passed = grep -q '^TEST sfu_mtr PASSED$$' $(1) || { \
  echo "FAIL $(2): no pass line, log in $(1)"; exit 1; }

SFU_MTR_SIM_TARGETS := $(addprefix tb-sfu-mtr-,$(call sfu_mtr_runs,$(SFU_MTR_SIZES),$(SFU_MTR_SEEDS)))
SFU_MTR_RANDOM_TARGETS := $(addprefix tb-sfu-mtr-random-,$(call sfu_mtr_runs,full formal,$(SFU_MTR_RANDOM_SEEDS)))
SFU_MTR_VLT_TARGETS := $(addprefix tb-sfu-mtr-vlt-,$(call sfu_mtr_runs,full formal,1))

.PHONY: tb-sfu-mtr $(SFU_MTR_SIM_TARGETS) $(SFU_MTR_RANDOM_TARGETS) $(SFU_MTR_VLT_TARGETS)

tb-sfu-mtr: $(SFU_MTR_SIM_TARGETS) $(SFU_MTR_RANDOM_TARGETS) $(SFU_MTR_VLT_TARGETS)

$(SFU_MTR_SIM_TARGETS): tb-sfu-mtr-%:
	@$(call sim_run,tb_sfu_mtr_$*,$(SFU_MTR_LIST),$(SFU_MTR_TOP),$(call sfu_mtr_seed,$*),+SEED=$(call sfu_mtr_seed,$*),$(sfu_mtr_defines_$(call sfu_mtr_size,$*)))
	@$(call sfu_mtr_passed,$(BUILD)/sim/tb_sfu_mtr_$*/run.log,$@)

# From a random start state of the unit, memories included
$(SFU_MTR_RANDOM_TARGETS): tb-sfu-mtr-random-%:
	@if [ -z "$(call sim_random_state,1,dem_sfu_mtr)" ]; then \
	  echo "FAIL $@: no random start state option for the simulator"; exit 1; fi
	@$(call sim_run,tb_sfu_mtr_random_$*,$(SFU_MTR_LIST),$(SFU_MTR_TOP),$(call sfu_mtr_seed,$*),+SEED=$(call sfu_mtr_seed,$*),$(sfu_mtr_defines_$(call sfu_mtr_size,$*)) $(call sim_random_state,$(call sfu_mtr_seed,$*),dem_sfu_mtr))
	@$(call sfu_mtr_passed,$(BUILD)/sim/tb_sfu_mtr_random_$*/run.log,$@)

# The same testbench in Verilator, which make coverage also runs
$(SFU_MTR_VLT_TARGETS): tb-sfu-mtr-vlt-%:
	@$(call vlt_run,tb_sfu_mtr_$*,$(SFU_MTR_LIST),$(SFU_MTR_TOP),$(call sfu_mtr_seed,$*),+SEED=$(call sfu_mtr_seed,$*),$(sfu_mtr_defines_$(call sfu_mtr_size,$*)))
	@$(call sfu_mtr_passed,$(BUILD)/vlt/tb_sfu_mtr_$*/run.log,$@)

TEST_TARGETS += $(SFU_MTR_SIM_TARGETS) $(SFU_MTR_RANDOM_TARGETS) $(SFU_MTR_VLT_TARGETS)
