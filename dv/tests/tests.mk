# Top-level testbench runs

TB_BUILDS := flow host
TB_SEEDS := dv/tests/cases/seeds.txt
TB_TOP := tb

# Tests also run in the simulator from a random start state
TB_RANDOM_START := reset

# Tests that fail for a reason given in the README's known issues. They run
# in every target as usual, but their failure does not fail the target.
TB_KNOWN_FAIL ?=
tb_known_fail = $(if $(filter $(call tb_test,$(1)),$(TB_KNOWN_FAIL)), \
  echo "KNOWN ISSUE tb_$(1) fails as listed in the README's known issues", exit 1)

TB_TESTS := $(shell awk '!/^\#/ && NF > 1 {print $$1}' $(TB_SEEDS))
tb_seeds = $(shell awk '$$1 == "$(1)" {for (i = 2; i <= NF; i++) print $$i}' $(TB_SEEDS))

# Run names are BUILD-TEST-SEED
tb_runs = $(foreach build,$(TB_BUILDS),$(foreach test,$(1),$(foreach seed,$(call tb_seeds,$(test)),$(build)-$(test)-$(seed))))
tb_build = $(word 1,$(subst -, ,$(1)))
tb_test = $(word 2,$(subst -, ,$(1)))
tb_seed = $(word 3,$(subst -, ,$(1)))
tb_plusargs = +TEST=$(call tb_test,$(1)) +SEED=$(call tb_seed,$(1)) $(TB_PLUSARGS)

# A run passes only if the test printed its pass line, so a simulator that
# stops early with exit 0 fails it
tb_passed = grep -q '^TEST $(call tb_test,$(1)) PASSED$$' $(BUILD)/sim/$(2)/run.log || { \
  echo "FAIL $(2): no pass line, log in $(BUILD)/sim/$(2)/run.log"; exit 1; }

TB_SIM_TARGETS := $(addprefix tb-sim-,$(call tb_runs,$(TB_TESTS)))
TB_SIM_RANDOM_TARGETS := $(addprefix tb-simrand-,$(call tb_runs,$(filter $(TB_RANDOM_START),$(TB_TESTS))))

.PHONY: tb-sim $(TB_SIM_TARGETS) $(TB_SIM_RANDOM_TARGETS)

tb-sim: $(TB_SIM_TARGETS) $(TB_SIM_RANDOM_TARGETS)

$(TB_SIM_TARGETS): tb-sim-%:
	@( $(call sim_run,tb_$*,dv/tb/tb_$(call tb_build,$*).f,$(TB_TOP),$(call tb_seed,$*),$(call tb_plusargs,$*)) && \
	  $(call tb_passed,$*,tb_$*) ) || $(call tb_known_fail,$*)

$(TB_SIM_RANDOM_TARGETS): tb-simrand-%:
	@if [ -z "$(call sim_random_state,1,dem_top)" ]; then \
	  echo "FAIL tb-simrand-$*: no random start state option for the simulator"; exit 1; fi
	@( $(call sim_run,tb_$*_random,dv/tb/tb_$(call tb_build,$*).f,$(TB_TOP),$(call tb_seed,$*),$(call tb_plusargs,$*),$(call sim_random_state,$(call tb_seed,$*),dem_top)) && \
	  $(call tb_passed,$*,tb_$*_random) ) || $(call tb_known_fail,$*)

# Verilator runs every test in make coverage
TEST_TARGETS += $(TB_SIM_TARGETS) $(TB_SIM_RANDOM_TARGETS)
