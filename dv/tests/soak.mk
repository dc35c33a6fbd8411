# Soak runs of the random-traffic tests on extra seeds, outside make ci

SOAK_SEEDS := dv/tests/cases/soak_seeds.txt
SOAK_DIR := $(BUILD)/soak
SOAK_JOBS ?= $(NPROC)
# vlt is Verilator, sim the simulator
SOAK_TOOLS ?= vlt sim
# Simulator threads per run, so that SOAK_JOBS runs take SOAK_JOBS cores
SOAK_SIM_THREADS ?= 1
# Wall-clock limit of one run in seconds, on top of the testbench's own watchdog
SOAK_TIMEOUT ?= 5400

# Tests that need the learn unit
SOAK_FLOW_ONLY := learn_b2b learn_dr1 learn_full cov_learn_reset

# Runs that fail for a reason given in the README's known issues, as
# TOOL-BUILD-TEST-SEED or BUILD-TEST-SEED for both tools. They still run, and
# make soak reports them as known failures instead of failing.
SOAK_KNOWN_FAIL :=

# A shorter run can name its tests in SOAK_TESTS and take the first
# SOAK_SEED_LIMIT seeds of each
SOAK_TESTS := $(shell awk '!/^\#/ && NF > 1 {print $$1}' $(SOAK_SEEDS))
SOAK_SEED_LIMIT ?=
soak_all_seeds = $(shell awk '$$1 == "$(1)" {for (i = 2; i <= NF; i++) print $$i}' $(SOAK_SEEDS))
soak_seeds = $(if $(SOAK_SEED_LIMIT),$(wordlist 1,$(SOAK_SEED_LIMIT),$(call soak_all_seeds,$(1))), \
  $(call soak_all_seeds,$(1)))
soak_builds = $(if $(filter $(1),$(SOAK_FLOW_ONLY)),flow,$(TB_BUILDS))
SOAK_RUNS := $(foreach test,$(SOAK_TESTS),$(foreach build,$(call soak_builds,$(test)), \
  $(foreach seed,$(call soak_seeds,$(test)),$(build)-$(test)-$(seed))))
SOAK_RUN_TARGETS := $(foreach tool,$(SOAK_TOOLS),$(addprefix soak-$(tool)-,$(SOAK_RUNS)))

# The per-test rules of tests.mk and coverage.mk run each soak run, with the
# seed list swapped and the Verilator model kept apart from the coverage one.
# Their own known failures are cleared, so only SOAK_KNOWN_FAIL applies.
SOAK_MAKE = $(MAKE) --no-print-directory TB_SEEDS=$(SOAK_SEEDS) COV_SEEDS=$(SOAK_SEEDS) \
  COV_DIR=$(SOAK_DIR)/vlt TB_KNOWN_FAIL= COV_KNOWN_FAIL= SIM_THREADS=$(SOAK_SIM_THREADS)
soak_known = $(if $(filter $(1) $(patsubst soak-%,%,$(1)) $(patsubst soak-vlt-%,%,$(patsubst soak-sim-%,%,$(1))),$(SOAK_KNOWN_FAIL)), \
  echo "KNOWN ISSUE $(1) fails as listed in the README's known issues", exit 1)

.PHONY: soak soak-build $(SOAK_RUN_TARGETS)

soak-build:
	@if [ -n "$(filter vlt,$(SOAK_TOOLS))" ]; then \
	  for build in $(TB_BUILDS); do $(SOAK_MAKE) tb-cov-build-$$build || exit 1; done; fi

# One run: it passes only if the per-test rule passes within the time limit.
# That rule already fails a run whose log has no pass line.
$(addprefix soak-vlt-,$(SOAK_RUNS)): soak-vlt-%:
	@status=0; timeout $(SOAK_TIMEOUT) $(SOAK_MAKE) tb-cov-$* || status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL soak-vlt-$*: timed out after $(SOAK_TIMEOUT) s"; \
	elif [ $$status -ne 0 ]; then echo "FAIL soak-vlt-$*: exit status $$status"; \
	else exit 0; fi; \
	$(call soak_known,soak-vlt-$*)

$(addprefix soak-sim-,$(SOAK_RUNS)): soak-sim-%:
	@status=0; timeout $(SOAK_TIMEOUT) $(SOAK_MAKE) tb-sim-$* || status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL soak-sim-$*: timed out after $(SOAK_TIMEOUT) s"; \
	elif [ $$status -ne 0 ]; then echo "FAIL soak-sim-$*: exit status $$status"; \
	else exit 0; fi; \
	$(call soak_known,soak-sim-$*)

soak_one = start=$$(date +%s); \
  if nice -n 10 $(MAKE) --no-print-directory $$0 > $(SOAK_DIR)/runs/$$0.log 2>&1; then \
    if grep -q "^KNOWN ISSUE" $(SOAK_DIR)/runs/$$0.log; then result=known; else result=passed; fi; \
  else result=failed; fi; \
  echo "$$result: $$0 ($$(( $$(date +%s) - start )) s)" | tee -a $(SOAK_DIR)/runs/results.txt

# Every run, in the order of the seed file. Known failures
# are counted and named, and any other failure or missing result fails.
soak:
	@if [ -z "$(strip $(SOAK_RUN_TARGETS))" ]; then echo "FAIL soak: no runs"; exit 1; fi
	@rm -rf $(SOAK_DIR)/runs
	@mkdir -p $(SOAK_DIR)/runs
	@$(MAKE) --no-print-directory soak-build
	@start=$$(date +%s); \
	printf '%s\n' $(SOAK_RUN_TARGETS) | xargs -P $(SOAK_JOBS) -n 1 sh -c '$(soak_one)'; \
	echo "soak runs took $$(( $$(date +%s) - start )) s with $(SOAK_JOBS) jobs"
	@for target in $$(sed -n 's/^failed: \([^ ]*\) .*/\1/p' $(SOAK_DIR)/runs/results.txt); do \
	  echo "== $$target"; tail -n 15 $(SOAK_DIR)/runs/$$target.log; \
	done
	@test -f $(SOAK_DIR)/runs/results.txt || { echo "FAIL soak: no results"; exit 1; }
	@pass=$$(grep -c '^passed:' $(SOAK_DIR)/runs/results.txt); \
	known=$$(grep -c '^known:' $(SOAK_DIR)/runs/results.txt); \
	fail=$$(grep -c '^failed:' $(SOAK_DIR)/runs/results.txt); \
	sed -n 's/^known: \([^ ]*\) .*/known failure: \1/p' $(SOAK_DIR)/runs/results.txt; \
	echo "soak: $$pass passed, $$known known failures, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass + known + fail)) -eq $(words $(SOAK_RUN_TARGETS)) ]
