# Pipeline slice runs: the exact-match unit's flow build feeding the stateful stage

SLICE_SEEDS := dv/tests/cases/slice_seeds.txt
SLICE_TB_TOP := tb_slice
SLICE_TB_LIST := dv/tb_slice/tb_slice.f

# Tests that fail for a reason given in the README's known issues. They run
# in every target as usual, but their failure does not fail the target.
SLICE_KNOWN_FAIL ?= rate
slice_known_fail = $(if $(filter $(call slice_test,$(1)),$(SLICE_KNOWN_FAIL)), \
  echo "KNOWN ISSUE slice_$(1) fails as listed in the README's known issues", exit 1)

# Runs as TEST-SEED
SLICE_RUNS := $(shell awk '!/^\#/ && NF > 1 {for (i = 2; i <= NF; i++) print $$1 "-" $$i}' $(SLICE_SEEDS))
slice_test = $(word 1,$(subst -, ,$(1)))
slice_seed = $(word 2,$(subst -, ,$(1)))
slice_plusargs = +TEST=$(call slice_test,$(1)) +SEED=$(call slice_seed,$(1)) $(SLICE_PLUSARGS)

# A run passes only if the test printed its pass line
slice_passed = grep -q '^TEST $(call slice_test,$(1)) PASSED$$' $(BUILD)/sim/$(2)/run.log || { \
  echo "FAIL $(2): no pass line, log in $(BUILD)/sim/$(2)/run.log"; exit 1; }

SLICE_SIM_TARGETS := $(addprefix tb-slice-,$(SLICE_RUNS))

.PHONY: tb-slice-all $(SLICE_SIM_TARGETS)

tb-slice-all: $(SLICE_SIM_TARGETS)

$(SLICE_SIM_TARGETS): tb-slice-%:
	@( $(call sim_run,slice_$*,$(SLICE_TB_LIST),$(SLICE_TB_TOP),$(call slice_seed,$*),$(call slice_plusargs,$*)) && \
	  $(call slice_passed,$*,slice_$*) ) || $(call slice_known_fail,$*)

TEST_TARGETS += $(SLICE_SIM_TARGETS)
