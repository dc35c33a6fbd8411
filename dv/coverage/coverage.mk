# Line, branch and cover point coverage of the RTL over the top-level tests

COV_DIR := $(BUILD)/cov
COV_CONFIG := dv/coverage/coverage.vlt
COV_SOURCES := dv/coverage/dem_cov_start.sv dv/coverage/dem_cov_zero.cpp
COV_EXCLUSIONS := dv/coverage/exclusions.tsv
COV_PLAN := doc/test_plan.rst
COV_SEEDS := dv/tests/cases/cov_seeds.txt
COV_TARGET ?= 90
COV_JOBS ?= $(NPROC)
VERILATOR_COVERAGE ?= verilator_coverage
# Verilator splits a combinational block into its statements, and the split
# coverage counter then runs only when the model settles at time 0, so a block
# that runs every cycle would read as never run once the counts are cleared at
# reset. -fno-split keeps each counter with its block.
VERILATOR_COV_FLAGS := --coverage-line --coverage-user -fno-split

# Every test on the seeds of seeds.txt and the extra seeds of cov_seeds.txt
cov_seeds = $(sort $(call tb_seeds,$(1)) \
  $(shell awk '$$1 == "$(1)" {for (i = 2; i <= NF; i++) print $$i}' $(COV_SEEDS)))
cov_runs = $(foreach test,$(2),$(foreach build,$(1),$(foreach seed,$(call cov_seeds,$(test)),$(build)-$(test)-$(seed))))

# The long runs start first, longest first, so the short ones fill the other
# jobs around them
COV_LONG := rehash_fill90_dr3 rehash_fill85_dr3 occupancy_dr4 seq_order_dr7
COV_RUNS := $(call cov_runs,host flow,$(filter $(TB_TESTS),$(COV_LONG))) \
  $(call cov_runs,$(TB_BUILDS),$(filter-out $(COV_LONG),$(TB_TESTS)))
COV_RUN_TARGETS := $(addprefix tb-cov-,$(COV_RUNS))
COV_FEW_SEEDS := $(foreach test,$(TB_TESTS),$(if $(word 2,$(call cov_seeds,$(test))),,$(test)))

# Runs that fail for a reason given in the README's known issues: they run as
# usual, but their failure does not fail the target
COV_KNOWN_FAIL :=
cov_known_fail = $(if $(filter $(1),$(COV_KNOWN_FAIL)), \
  echo "KNOWN ISSUE tb_$(1) fails as listed in the README's known issues", \
  $(call tb_known_fail,$(1)))

cov_model = $(COV_DIR)/$(1)/obj/V$(TB_TOP)
cov_log = $(COV_DIR)/$(call tb_build,$(1))/$(call tb_test,$(1))-$(call tb_seed,$(1))

.PHONY: coverage coverage-report $(COV_RUN_TARGETS) $(addprefix tb-cov-build-,$(TB_BUILDS))

# One instrumented model per build; Verilator skips the rebuild when nothing changed
$(addprefix tb-cov-build-,$(TB_BUILDS)): tb-cov-build-%:
	@mkdir -p $(COV_DIR)/$*
	@echo "verilator coverage build of tb_$*"
	@start=$$(date +%s); \
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(VERILATOR_COV_FLAGS) -j $(NPROC) \
	  $(VERILATOR_WAIVERS) $(COV_CONFIG) -f dv/tb/tb_$*.f $(COV_SOURCES) --top-module $(TB_TOP) \
	  --Mdir $(COV_DIR)/$*/obj -o V$(TB_TOP) > $(COV_DIR)/$*/build.log 2>&1 || { \
	  tail -n 40 $(COV_DIR)/$*/build.log; \
	  echo "FAIL Verilator build of tb_$*, log in $(COV_DIR)/$*/build.log"; exit 1; }; \
	echo "built tb_$* in $$(( $$(date +%s) - start )) s"

# One test on one seed, writing its own data file. A run listed above, or a
# test listed in TB_KNOWN_FAIL, may fail without failing its run.
$(COV_RUN_TARGETS): tb-cov-%:
	@rm -f $(call cov_log,$*).dat
	@( $(call cov_model,$(call tb_build,$*)) +verilator+seed+$(call tb_seed,$*) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(call cov_log,$*).dat \
	  $(call tb_plusargs,$*) > $(call cov_log,$*).log 2>&1 && \
	  grep -q '^TEST .* PASSED$$' $(call cov_log,$*).log && test -s $(call cov_log,$*).dat ) || { \
	  tail -n 40 $(call cov_log,$*).log; \
	  echo "FAIL tb_$*: failed, no pass line or no coverage data, log in $(call cov_log,$*).log"; \
	  $(call cov_known_fail,$*); }

cov_one = start=$$(date +%s); \
  if $(MAKE) --no-print-directory $$0 > $(COV_DIR)/runs/$$0.log 2>&1; then \
    result=passed; else result=failed; fi; \
  echo "$$result: $$0 ($$(( $$(date +%s) - start )) s)" | tee -a $(COV_DIR)/runs/results.txt

# Every run, then the report. A failed run fails the target, and so does a
# test with fewer than two seeds.
coverage:
	@if [ -n "$(strip $(COV_FEW_SEEDS))" ]; then \
	  echo "FAIL coverage: tests with fewer than two seeds: $(COV_FEW_SEEDS)"; exit 1; fi
	@rm -rf $(COV_DIR)/runs $(COV_DIR)/*/*.dat
	@mkdir -p $(COV_DIR)/runs
	@for build in $(TB_BUILDS); do $(MAKE) --no-print-directory tb-cov-build-$$build || exit 1; done
	@start=$$(date +%s); \
	printf '%s\n' $(COV_RUN_TARGETS) | xargs -P $(COV_JOBS) -n 1 sh -c '$(cov_one)'; \
	echo "coverage runs took $$(( $$(date +%s) - start )) s with $(COV_JOBS) jobs"
	@for target in $$(sed -n 's/^failed: \([^ ]*\) .*/\1/p' $(COV_DIR)/runs/results.txt); do \
	  echo "== $$target"; tail -n 15 $(COV_DIR)/runs/$$target.log; \
	done
	@report=0; $(MAKE) --no-print-directory coverage-report || report=1; \
	pass=$$(grep -c '^passed:' $(COV_DIR)/runs/results.txt); \
	fail=$$(grep -c '^failed:' $(COV_DIR)/runs/results.txt); \
	echo "coverage runs: $$pass passed, $$fail failed"; \
	[ $$report -eq 0 ] && [ $$fail -eq 0 ] && [ $$((pass + fail)) -eq $(words $(COV_RUN_TARGETS)) ]

# Merged data, annotated sources for reading the holes, and the check
coverage-report:
	@ls $(COV_DIR)/*/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no data files"; exit 1; }
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DIR)/*/*.dat
	@rm -rf $(COV_DIR)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 \
	  $(COV_DIR)/merged.dat > /dev/null
	@python3 dv/coverage/check_coverage.py --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) \
	  --target $(COV_TARGET) --holes $(COV_DIR)/holes.txt $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/report.txt; status=$$?; cat $(COV_DIR)/report.txt; exit $$status
