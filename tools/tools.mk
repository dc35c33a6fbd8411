# Tool commands and recipes for the flow

NPROC ?= $(shell nproc)
BUILD ?= build

# Simulator, synthesis, router, equivalence checker
SIM ?= poppy
SYNTH ?= gatesyn
PNR ?= laypnr
LEC ?= eqcheck

# Open tools
VERILATOR ?= verilator
SLANG ?= slang

# Commands that make ci runs
CI_TOOLS = $(SIM) $(SYNTH) $(VERILATOR) $(SLANG) python3

VERILATOR_TB_FLAGS ?= --binary --timing --assert --x-assign unique --x-initial unique
VERILATOR_WAIVERS ?=

# Synthesis lint: no latches, loops, undriven or multiply driven nets. Macro
# models are read as trusted files and not judged.
# $(call synth_lint,LIST,TOP,LOG,MACRO_MODELS)
synth_lint = mkdir -p $(dir $(3)) && \
  $(SYNTH) lint --top $(2) --rules chip --no-latches --threads $(NPROC) \
  $(foreach model,$(4),--ours $(model)) -f $(1) \
  > $(3) 2>&1 || { grep -E '^(ERROR|Warning)' $(3) | head -n 60; \
  echo "FAIL synthesis lint of $(1), log in $(3)"; exit 1; }

# Simulator: compile and run a file list. The simulator takes every core by
# default; SIM_THREADS caps the threads of one run, its build included, for
# runs side by side.
# $(call sim_run,NAME,LIST,TOP,SEED,PLUSARGS,OPTIONS)
SIM_THREADS ?=
sim_run = mkdir -p $(BUILD)/sim/$(strip $(1)) && \
  echo "sim $(strip $(1)) seed $(strip $(4))" && \
  $(SIM) sim -f $(strip $(2)) --top $(strip $(3)) --seed $(strip $(4)) \
  $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS)) $(6) $(5) \
  > $(BUILD)/sim/$(strip $(1))/run.log 2>&1 || { tail -n 40 $(BUILD)/sim/$(strip $(1))/run.log; \
  echo "FAIL $(strip $(1)), log in $(BUILD)/sim/$(strip $(1))/run.log"; exit 1; }

# Simulator options for a random start state of every instance of a module
# $(call sim_random_state,SEED,MODULE)
sim_random_state = --two-state=random:$(strip $(1)) --two-state-module $(strip $(2))

# Verilator: build the same testbench and run it
# $(call vlt_run,NAME,LIST,TOP,SEED,PLUSARGS,OPTIONS); SEED must not be 0
vlt_dir = $(BUILD)/vlt/$(strip $(1))
vlt_run = mkdir -p $(vlt_dir) && \
  echo "verilator $(strip $(1)) seed $(strip $(4))" && \
  { $(VERILATOR) $(VERILATOR_TB_FLAGS) -j $(NPROC) $(VERILATOR_WAIVERS) $(6) \
  -f $(strip $(2)) --top-module $(strip $(3)) --Mdir $(vlt_dir)/obj -o V$(strip $(3)) \
  > $(vlt_dir)/build.log 2>&1 || { tail -n 40 $(vlt_dir)/build.log; \
  echo "FAIL $(strip $(1)) build, log in $(vlt_dir)/build.log"; exit 1; }; } && \
  { $(vlt_dir)/obj/V$(strip $(3)) +verilator+seed+$(strip $(4)) +verilator+rand+reset+2 $(5) \
  > $(vlt_dir)/run.log 2>&1 || { tail -n 40 $(vlt_dir)/run.log; \
  echo "FAIL $(strip $(1)), log in $(vlt_dir)/run.log"; exit 1; }; }
