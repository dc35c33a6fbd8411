# Dharan-EM build flow

BUILD := build
BUILDS := flow host
TOP := dem_top

# Stateful stage: its own file list and top
SFU_TOP := dem_sfu_top
SFU_LIST := rtl/sfu.f
SFU_CHECKERS := dv/sva/dem_sfu_top_sva.sv dv/sva/dem_sfu_ctr_sva.sv dv/sva/dem_sfu_mtr_sva.sv \
  dv/sva/dem_sfu_cmd_sva.sv dv/sva/dem_ram_tp_sva.sv

VERILATOR_WAIVERS := lint/verilator.vlt

# Simulation models of the PDK memory macros, used only in the synthesis view
MACRO_MODELS := $(wildcard rtl/macros/*.v)

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

# Test fragments of the testbench
DV_FRAGMENTS := dv/tests/tests.mk dv/tests/model.mk dv/hash/hash.mk dv/mutants/mutants.mk \
  dv/formal/formal.mk dv/gls/gls.mk dv/tests/soak.mk \
  dv/tests/sfu_tests.mk dv/tb_sfu/sfu_model.mk dv/tb_sfu_mtr/sfu_mtr.mk dv/tb_ram_tp/ram_tp.mk \
  dv/tests/slice.mk dv/coverage/coverage.mk
TEST_TARGETS :=
.DEFAULT_GOAL := all
include $(DV_FRAGMENTS)

.PHONY: all ci check-tools lint elab test clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) lint-sfu elab-sfu

all: ci

ci: check-tools
	$(MAKE) --no-print-directory lint
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory mutants MUTANT_JOBS=$(NPROC)

check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Lint: the RTL of each build as Verilog-2005, in its simulation view and in its
# synthesis view with the macro models, then with the top's checker
lint: $(addprefix lint-,$(BUILDS)) lint-sfu

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only --quiet-stats -Wall $(VERILATOR_WAIVERS) -f rtl/$*.f \
	  --top-module $(TOP)
	$(SLANG) -q --std 1364-2005 -Wextra -Werror -f rtl/$*.f --top $(TOP)
	$(VERILATOR) --lint-only --quiet-stats -Wall -DSYNTHESIS $(VERILATOR_WAIVERS) -f rtl/$*.f \
	  $(MACRO_MODELS) --top-module $(TOP)
	$(SLANG) -q --std 1364-2005 -Wextra -Werror -DSYNTHESIS -f rtl/$*.f $(MACRO_MODELS) \
	  --top $(TOP)
	$(VERILATOR) --lint-only --quiet-stats -Wall $(VERILATOR_WAIVERS) -f rtl/$*.f \
	  dv/sva/dem_top_sva.sv --top-module $(TOP)
	$(SLANG) -q --map-keyword-version '1364-2005+$(CURDIR)/rtl/*.v' -Wextra -Werror \
	  -f rtl/$*.f dv/sva/dem_top_sva.sv --top $(TOP)

# The stateful stage at full size as above, then with its checkers at the
# formal and the narrow timestamp sizes
SFU_LINT_SIZES := DEM_SIZE_FORMAL DEM_SFU_TS_NARROW

lint-sfu:
	$(VERILATOR) --lint-only --quiet-stats -Wall $(VERILATOR_WAIVERS) -f $(SFU_LIST) \
	  --top-module $(SFU_TOP)
	$(SLANG) -q --std 1364-2005 -Wextra -Werror -f $(SFU_LIST) --top $(SFU_TOP)
	$(VERILATOR) --lint-only --quiet-stats -Wall -DSYNTHESIS $(VERILATOR_WAIVERS) -f $(SFU_LIST) \
	  $(MACRO_MODELS) --top-module $(SFU_TOP)
	$(SLANG) -q --std 1364-2005 -Wextra -Werror -DSYNTHESIS -f $(SFU_LIST) $(MACRO_MODELS) \
	  --top $(SFU_TOP)
	$(VERILATOR) --lint-only --quiet-stats -Wall $(VERILATOR_WAIVERS) -f $(SFU_LIST) \
	  $(SFU_CHECKERS) --top-module $(SFU_TOP)
	$(SLANG) -q --map-keyword-version '1364-2005+$(CURDIR)/rtl/*.v' -Wextra -Werror \
	  -f $(SFU_LIST) $(SFU_CHECKERS) --top $(SFU_TOP)
	$(foreach size,$(SFU_LINT_SIZES), \
	  $(VERILATOR) --lint-only --quiet-stats -Wall -D$(size) $(VERILATOR_WAIVERS) \
	  -f $(SFU_LIST) $(SFU_CHECKERS) --top-module $(SFU_TOP) && \
	  $(SLANG) -q --std 1364-2005 -Wextra -Werror -D$(size) -f $(SFU_LIST) --top $(SFU_TOP) && \
	  $(SLANG) -q --map-keyword-version '1364-2005+$(CURDIR)/rtl/*.v' -Wextra -Werror \
	  -D$(size) -f $(SFU_LIST) $(SFU_CHECKERS) --top $(SFU_TOP) &&) true

# Elaboration in synthesis
elab: $(addprefix elab-,$(BUILDS)) elab-sfu

elab-sfu:
	@echo "synthesis lint $(SFU_LIST)"
	@$(call synth_lint,$(SFU_LIST),$(SFU_TOP),$(BUILD)/elab/sfu.log,$(MACRO_MODELS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "synthesis lint rtl/$*.f"
	@$(call synth_lint,rtl/$*.f,$(TOP),$(BUILD)/elab/$*.log,$(MACRO_MODELS))

# Tests listed by the fragments, TEST_JOBS at a time, each with its output in
# build/test. A target that ends well only because its test is a listed known
# failure is reported as such, not as passed.
TEST_JOBS ?= $(NPROC)

test_one = start=$$(date +%s); \
  if $(MAKE) --no-print-directory $$0 > $(BUILD)/test/$$0.log 2>&1; then \
    if grep -q "^KNOWN ISSUE" $(BUILD)/test/$$0.log; then result=known; else result=passed; fi; \
  else result=failed; fi; \
  echo "$$result: $$0 ($$(( $$(date +%s) - start )) s)" | tee -a $(BUILD)/test/results.txt

test:
	@if [ -z "$(strip $(TEST_TARGETS))" ]; then \
	  echo "test: no test targets are defined"; exit 1; fi
	@rm -rf $(BUILD)/test
	@mkdir -p $(BUILD)/test
	@printf '%s\n' $(TEST_TARGETS) | xargs -P $(TEST_JOBS) -n 1 sh -c '$(test_one)'
	@pass=$$(grep -c '^passed:' $(BUILD)/test/results.txt); \
	known=$$(grep -c '^known:' $(BUILD)/test/results.txt); \
	fail=$$(grep -c '^failed:' $(BUILD)/test/results.txt); \
	for target in $$(sed -n 's/^failed: \([^ ]*\) .*/\1/p' $(BUILD)/test/results.txt); do \
	  echo "== $$target"; tail -n 15 $(BUILD)/test/$$target.log; \
	done; \
	echo "test: $$pass passed, $$known known failures (README, Known issues), $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass + known + fail)) -eq $(words $(TEST_TARGETS)) ]

clean:
	rm -rf $(BUILD)
