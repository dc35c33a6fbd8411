# Line, branch and cover point coverage of the RTL over the top-level tests of
# the exact-match unit and of the stateful stage, each block with its own
# report. This file reads the stage's run lists, so it is included after
# sfu_tests.mk.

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

# Stateful stage: one model per timestamp size, named sfu and sfunarrow as
# its simulator runs are, and every test of make test at each size it runs
# at, on its first seed. Further seeds reach no more of the RTL or of the
# cover points, and each adds a run to the wall time of make ci, so the
# stage does not take the exact-match unit's rule of two seeds a test.
SFU_COV_SIZES := sfu sfunarrow
sfu_cov_list_sfu := $(SFU_TB_LIST)
sfu_cov_list_sfunarrow := $(SFU_TB_NARROW_LIST)
sfu_cov_first = $(shell awk '!/^\#/ && NF > 2 && $$2 == "$(2)" {print "$(1)-" $$1 "-" $$3}' $(SFU_SEEDS))
sfu_cov_size = $(word 1,$(subst -, ,$(1)))
sfu_cov_run = $(patsubst $(call sfu_cov_size,$(1))-%,%,$(1))

# The stage's longer runs go first, after those of the exact-match unit
SFU_COV_LONG := random rate_% conform_% reset_mid latency slot_pacing
SFU_COV_ALL := $(call sfu_cov_first,sfu,full) $(call sfu_cov_first,sfunarrow,narrow)
sfu_cov_is_long = $(filter $(SFU_COV_LONG),$(call sfu_test,$(call sfu_cov_run,$(1))))
SFU_COV_RUNS := $(foreach run,$(SFU_COV_ALL),$(if $(call sfu_cov_is_long,$(run)),$(run))) \
  $(foreach run,$(SFU_COV_ALL),$(if $(call sfu_cov_is_long,$(run)),,$(run)))
SFU_COV_RUN_TARGETS := $(addprefix sfu-cov-,$(SFU_COV_RUNS))
sfu_cov_log = $(COV_DIR)/$(call sfu_cov_size,$(1))/$(call sfu_cov_run,$(1))

.PHONY: coverage coverage-report coverage-report-sfu $(COV_RUN_TARGETS) $(SFU_COV_RUN_TARGETS)
.PHONY: $(addprefix tb-cov-build-,$(TB_BUILDS) $(SFU_COV_SIZES))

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

# The stage's models build as the first jobs of the run pool, beside the
# exact-match unit's long runs, so their compile takes free cores and not
# wall time of its own. A build marks its folder while it runs and when it
# fails, and a stage run waits for the mark to go before it starts.
SFU_COV_WAIT ?= 1800

$(addprefix tb-cov-build-,$(SFU_COV_SIZES)): tb-cov-build-%:
	@mkdir -p $(COV_DIR)/$*
	@rm -f $(COV_DIR)/$*/failed
	@touch $(COV_DIR)/$*/building
	@echo "verilator coverage build of $*"
	@start=$$(date +%s); \
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(VERILATOR_COV_FLAGS) -j $(NPROC) \
	  $(VERILATOR_WAIVERS) $(COV_CONFIG) -f $(sfu_cov_list_$*) $(COV_SOURCES) \
	  --top-module $(SFU_TB_TOP) --Mdir $(COV_DIR)/$*/obj -o V$(SFU_TB_TOP) \
	  > $(COV_DIR)/$*/build.log 2>&1 || { \
	  touch $(COV_DIR)/$*/failed; rm -f $(COV_DIR)/$*/building; \
	  tail -n 40 $(COV_DIR)/$*/build.log; \
	  echo "FAIL Verilator build of $*, log in $(COV_DIR)/$*/build.log"; exit 1; }; \
	rm -f $(COV_DIR)/$*/building; \
	echo "built $* in $$(( $$(date +%s) - start )) s"

# One stage run, as above, under the stage's own known failures
$(SFU_COV_RUN_TARGETS): sfu-cov-%:
	@waited=0; \
	while [ -e $(COV_DIR)/$(call sfu_cov_size,$*)/building ] && [ $$waited -lt $(SFU_COV_WAIT) ]; do \
	  sleep 2; waited=$$((waited + 2)); done; \
	if [ -e $(COV_DIR)/$(call sfu_cov_size,$*)/building ] || \
	  [ -e $(COV_DIR)/$(call sfu_cov_size,$*)/failed ]; then \
	  echo "FAIL sfu-cov-$*: no model of $(call sfu_cov_size,$*) after $$waited s"; exit 1; fi
	@rm -f $(call sfu_cov_log,$*).dat
	@( $(COV_DIR)/$(call sfu_cov_size,$*)/obj/V$(SFU_TB_TOP) \
	  +verilator+seed+$(call sfu_seed,$(call sfu_cov_run,$*)) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(call sfu_cov_log,$*).dat \
	  $(call sfu_plusargs,$(call sfu_cov_run,$*)) > $(call sfu_cov_log,$*).log 2>&1 && \
	  grep -q '^TEST $(call sfu_test,$(call sfu_cov_run,$*)) PASSED$$' $(call sfu_cov_log,$*).log && \
	  test -s $(call sfu_cov_log,$*).dat ) || { \
	  tail -n 40 $(call sfu_cov_log,$*).log; \
	  echo "FAIL sfu-cov-$*: failed, no pass line or no coverage data, log in $(call sfu_cov_log,$*).log"; \
	  $(call sfu_known_fail,$(call sfu_cov_run,$*)); }

cov_one = start=$$(date +%s); \
  if $(MAKE) --no-print-directory $$0 > $(COV_DIR)/runs/$$0.log 2>&1; then \
    result=passed; else result=failed; fi; \
  echo "$$result: $$0 ($$(( $$(date +%s) - start )) s)" | tee -a $(COV_DIR)/runs/results.txt

# Every run of both blocks in one pool, then the two reports. A failed run or
# build fails the target, and so does a test of the exact-match unit with
# fewer than two seeds.
COV_ALL_RUN_TARGETS := $(addprefix tb-cov-build-,$(SFU_COV_SIZES)) \
  $(addprefix tb-cov-,$(call cov_runs,host flow,$(filter $(TB_TESTS),$(COV_LONG)))) \
  $(SFU_COV_RUN_TARGETS) \
  $(addprefix tb-cov-,$(call cov_runs,$(TB_BUILDS),$(filter-out $(COV_LONG),$(TB_TESTS))))

coverage:
	@if [ -n "$(strip $(COV_FEW_SEEDS))" ]; then \
	  echo "FAIL coverage: tests with fewer than two seeds: $(COV_FEW_SEEDS)"; exit 1; fi
	@if [ -z "$(strip $(SFU_COV_RUN_TARGETS))" ]; then \
	  echo "FAIL coverage: no runs of the stateful stage"; exit 1; fi
	@rm -rf $(COV_DIR)/runs $(COV_DIR)/*/*.dat $(COV_DIR)/*/building
	@mkdir -p $(COV_DIR)/runs
	@start=$$(date +%s); \
	for build in $(TB_BUILDS); do $(MAKE) --no-print-directory tb-cov-build-$$build || exit 1; done; \
	echo "coverage builds took $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
	printf '%s\n' $(COV_ALL_RUN_TARGETS) | xargs -P $(COV_JOBS) -n 1 sh -c '$(cov_one)'; \
	echo "coverage runs took $$(( $$(date +%s) - start )) s with $(COV_JOBS) jobs"
	@for target in $$(sed -n 's/^failed: \([^ ]*\) .*/\1/p' $(COV_DIR)/runs/results.txt); do \
	  echo "== $$target"; tail -n 15 $(COV_DIR)/runs/$$target.log; \
	done
	@report=0; $(MAKE) --no-print-directory coverage-report || report=1; \
	$(MAKE) --no-print-directory coverage-report-sfu || report=1; \
	pass=$$(grep -c '^passed:' $(COV_DIR)/runs/results.txt); \
	fail=$$(grep -c '^failed:' $(COV_DIR)/runs/results.txt); \
	echo "coverage runs: $$pass passed, $$fail failed"; \
	[ $$report -eq 0 ] && [ $$fail -eq 0 ] && [ $$((pass + fail)) -eq $(words $(COV_ALL_RUN_TARGETS)) ]

# Merged data, annotated sources for reading the holes, and the check, for
# each block with the cover points of its own section of the test plan
# $(call cov_report,NAME,DATA DIRS,BLOCK,SECTION)
cov_report = ls $(addsuffix /*.dat,$(2)) > /dev/null 2>&1 || { \
  echo "FAIL coverage: no data files in $(2)"; exit 1; }; \
  $(VERILATOR_COVERAGE) --write $(COV_DIR)/$(1)merged.dat $(addsuffix /*.dat,$(2)) && \
  rm -rf $(COV_DIR)/$(1)annotated && \
  $(VERILATOR_COVERAGE) --annotate $(COV_DIR)/$(1)annotated --annotate-min 1 \
  $(COV_DIR)/$(1)merged.dat > /dev/null && \
  { python3 dv/coverage/check_coverage.py --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) \
  --section '$(4)' --block $(3) --target $(COV_TARGET) --holes $(COV_DIR)/$(1)holes.txt \
  $(COV_DIR)/$(1)merged.dat > $(COV_DIR)/$(1)report.txt; status=$$?; \
  cat $(COV_DIR)/$(1)report.txt; exit $$status; }

coverage-report:
	@$(call cov_report,,$(addprefix $(COV_DIR)/,$(TB_BUILDS)),em,Coverage)

coverage-report-sfu:
	@echo "stateful stage"
	@$(call cov_report,sfu_,$(addprefix $(COV_DIR)/,$(SFU_COV_SIZES)),sfu,Stateful stage)
