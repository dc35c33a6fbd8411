# Stateful stage testbench runs

# Seeds of the main tests and of the directed tests
SFU_SEEDS := dv/tests/cases/sfu_seeds.txt dv/tests/cases/sfu_directed_seeds.txt
SFU_TB_TOP := tb
SFU_TB_LIST := dv/tb_sfu/tb_sfu.f
SFU_TB_NARROW_LIST := dv/tb_sfu/tb_sfu_narrow.f

# Tests also run in the simulator from a random start state, at full size
SFU_RANDOM_START := reset_mid

# Tests that fail for a reason given in the README's known issues. They run
# in every target as usual, but their failure does not fail the target.
SFU_KNOWN_FAIL ?=
sfu_known_fail = $(if $(filter $(call sfu_test,$(1)),$(SFU_KNOWN_FAIL)), \
  echo "KNOWN ISSUE sfu_$(1) fails as listed in the README's known issues", exit 1)

# Runs of one size (full or narrow) as TEST-SEED
sfu_size_runs = $(shell awk '!/^\#/ && NF > 2 && $$2 == "$(1)" {for (i = 3; i <= NF; i++) print $$1 "-" $$i}' $(SFU_SEEDS))
sfu_test = $(word 1,$(subst -, ,$(1)))
sfu_seed = $(word 2,$(subst -, ,$(1)))
sfu_plusargs = +TEST=$(call sfu_test,$(1)) +SEED=$(call sfu_seed,$(1)) $(SFU_PLUSARGS)

# A run passes only if the test printed its pass line
sfu_passed = grep -q '^TEST $(call sfu_test,$(1)) PASSED$$' $(BUILD)/sim/$(2)/run.log || { \
  echo "FAIL $(2): no pass line, log in $(BUILD)/sim/$(2)/run.log"; exit 1; }

SFU_FULL_RUNS := $(call sfu_size_runs,full)
SFU_NARROW_RUNS := $(call sfu_size_runs,narrow)
SFU_SIM_TARGETS := $(addprefix tb-sfu-,$(SFU_FULL_RUNS))
SFU_SIM_NARROW_TARGETS := $(addprefix tb-sfunarrow-,$(SFU_NARROW_RUNS))
SFU_SIM_RANDOM_TARGETS := $(addprefix tb-sfurand-,$(filter $(addsuffix -%,$(SFU_RANDOM_START)),$(SFU_FULL_RUNS)))

.PHONY: tb-sfu-all $(SFU_SIM_TARGETS) $(SFU_SIM_NARROW_TARGETS) $(SFU_SIM_RANDOM_TARGETS)

tb-sfu-all: $(SFU_SIM_TARGETS) $(SFU_SIM_NARROW_TARGETS) $(SFU_SIM_RANDOM_TARGETS)

$(SFU_SIM_TARGETS): tb-sfu-%:
	@( $(call sim_run,sfu_$*,$(SFU_TB_LIST),$(SFU_TB_TOP),$(call sfu_seed,$*),$(call sfu_plusargs,$*)) && \
	  $(call sfu_passed,$*,sfu_$*) ) || $(call sfu_known_fail,$*)

$(SFU_SIM_NARROW_TARGETS): tb-sfunarrow-%:
	@( $(call sim_run,sfunarrow_$*,$(SFU_TB_NARROW_LIST),$(SFU_TB_TOP),$(call sfu_seed,$*),$(call sfu_plusargs,$*)) && \
	  $(call sfu_passed,$*,sfunarrow_$*) ) || $(call sfu_known_fail,$*)

$(SFU_SIM_RANDOM_TARGETS): tb-sfurand-%:
	@if [ -z "$(call sim_random_state,1,dem_sfu_top)" ]; then \
	  echo "FAIL tb-sfurand-$*: no random start state option for the simulator"; exit 1; fi
	@( $(call sim_run,sfurand_$*,$(SFU_TB_LIST),$(SFU_TB_TOP),$(call sfu_seed,$*),$(call sfu_plusargs,$*),$(call sim_random_state,$(call sfu_seed,$*),dem_sfu_top)) && \
	  $(call sfu_passed,$*,sfurand_$*) ) || $(call sfu_known_fail,$*)

TEST_TARGETS += $(SFU_SIM_TARGETS) $(SFU_SIM_NARROW_TARGETS) $(SFU_SIM_RANDOM_TARGETS)
