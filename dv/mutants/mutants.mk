# Mutation testing: every row of the mutant table on its own copy of the design

MUTANT_JOBS ?= 1
MUTANT_TIMEOUT ?= 900
MUTANT_IDS ?=
MUTANT_UNITS ?=
MUTANT_REV ?=
MUTANT_EQY_JOBS ?= 4
MUTANT_EQY_TIMEOUT ?= 1800

mutant_args = --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
  --verilator $(or $(VERILATOR),verilator) --slang $(or $(SLANG),slang) \
  $(addprefix --id ,$(MUTANT_IDS)) $(addprefix --unit ,$(MUTANT_UNITS)) \
  $(addprefix --rev ,$(MUTANT_REV)) --eqy-jobs $(MUTANT_EQY_JOBS) \
  --eqy-timeout $(MUTANT_EQY_TIMEOUT)

.PHONY: mutants mutants-lint mutants-baseline mutants-eqy

# Each test on an unmodified copy first, then every selected row
mutants:
	python3 dv/mutants/run_mutants.py $(mutant_args)

# Every row applied to a copy and linted, with no test run
mutants-lint:
	python3 dv/mutants/run_mutants.py $(mutant_args) --dry-run

# The rows' tests on an unmodified copy only
mutants-baseline:
	python3 dv/mutants/run_mutants.py $(mutant_args) --baseline-only

# Equivalence proofs in dv/mutants/eqy, each in both builds or at each of the stage's sizes
mutants-eqy:
	python3 dv/mutants/eqy/run_eqy.py --build $(BUILD)/mutants/eqy --jobs $(MUTANT_EQY_JOBS) \
	  --timeout $(MUTANT_EQY_TIMEOUT) $(addprefix --id ,$(MUTANT_IDS)) $(addprefix --rev ,$(MUTANT_REV))
