# Top-level testbench runs

TB_BUILDS := flow host
TB_SEEDS := dv/tests/cases/seeds.txt
TB_TOP := tb

# Tests also run in the simulator from a random start state. Verilator runs
# always start from one.
TB_RANDOM_START := reset

# Verilator runs each test on its first seed. The occupancy fill takes over
# five minutes a build there, against half a minute in the simulator, so it
# runs in the simulator only.
TB_VLT_SKIP ?= occupancy_dr4 rehash_fill85_dr3 rehash_fill90_dr3

# Tests that fail for a reason given in the README's known issues. They run
# in every target as usual, but their failure does not fail the target.
TB_KNOWN_FAIL ?= search_rate
tb_known_fail = $(if $(filter $(call tb_test,$(1)),$(TB_KNOWN_FAIL)), \
  echo "KNOWN ISSUE tb_$(1) fails as listed in the README's known issues", exit 1)

TB_TESTS := $(shell awk '!/^\#/ && NF > 1 {print $$1}' $(TB_SEEDS))
tb_seeds = $(shell awk '$$1 == "$(1)" {for (i = 2; i <= NF; i++) print $$i}' $(TB_SEEDS))

# Run names are BUILD-TEST-SEED
tb_runs = $(foreach build,$(TB_BUILDS),$(foreach test,$(1),$(foreach seed,$(call tb_seeds,$(test)),$(build)-$(test)-$(seed))))
tb_first_runs = $(foreach build,$(TB_BUILDS),$(foreach test,$(1),$(build)-$(test)-$(firstword $(call tb_seeds,$(test)))))
tb_build = $(word 1,$(subst -, ,$(1)))
tb_test = $(word 2,$(subst -, ,$(1)))
tb_seed = $(word 3,$(subst -, ,$(1)))
tb_plusargs = +TEST=$(call tb_test,$(1)) +SEED=$(call tb_seed,$(1)) $(TB_PLUSARGS)

# Verilator runs the walk test at a lower fill: it simulates this block about
# ten times slower than the simulator
TB_VLT_PLUSARGS_seq_order_dr7 := +FILL=1000

TB_SIM_TARGETS := $(addprefix tb-sim-,$(call tb_runs,$(TB_TESTS)))
TB_SIM_RANDOM_TARGETS := $(addprefix tb-simrand-,$(call tb_runs,$(filter $(TB_RANDOM_START),$(TB_TESTS))))
TB_VLT_TARGETS := $(addprefix tb-vlt-,$(call tb_first_runs,$(filter-out $(TB_VLT_SKIP),$(TB_TESTS))))

.PHONY: tb-sim tb-vlt $(TB_SIM_TARGETS) $(TB_SIM_RANDOM_TARGETS) $(TB_VLT_TARGETS)
.PHONY: $(addprefix tb-vlt-build-,$(TB_BUILDS))

tb-sim: $(TB_SIM_TARGETS) $(TB_SIM_RANDOM_TARGETS)
tb-vlt: $(TB_VLT_TARGETS)

$(TB_SIM_TARGETS): tb-sim-%:
	@( $(call sim_run,tb_$*,dv/tb/tb_$(call tb_build,$*).f,$(TB_TOP),$(call tb_seed,$*),$(call tb_plusargs,$*)) ) || \
	  $(call tb_known_fail,$*)

$(TB_SIM_RANDOM_TARGETS): tb-simrand-%:
	@if [ -z "$(call sim_random_state,1,dem_top)" ]; then \
	  echo "FAIL tb-simrand-$*: no random start state option for the simulator"; exit 1; fi
	@( $(call sim_run,tb_$*_random,dv/tb/tb_$(call tb_build,$*).f,$(TB_TOP),$(call tb_seed,$*),$(call tb_plusargs,$*),$(call sim_random_state,$(call tb_seed,$*),dem_top)) ) || \
	  $(call tb_known_fail,$*)

# One Verilator model per build; Verilator skips the rebuild when nothing changed
tb_vlt_dir = $(BUILD)/vlt/tb_$(1)

$(addprefix tb-vlt-build-,$(TB_BUILDS)): tb-vlt-build-%:
	@mkdir -p $(call tb_vlt_dir,$*)
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) -j $(NPROC) $(VERILATOR_WAIVERS) \
	  -f dv/tb/tb_$*.f --top-module $(TB_TOP) --Mdir $(call tb_vlt_dir,$*)/obj -o V$(TB_TOP) \
	  > $(call tb_vlt_dir,$*)/build.log 2>&1 || { tail -n 40 $(call tb_vlt_dir,$*)/build.log; \
	  echo "FAIL Verilator build of tb_$*, log in $(call tb_vlt_dir,$*)/build.log"; exit 1; }

$(foreach build,$(TB_BUILDS),$(eval $(filter tb-vlt-$(build)-%,$(TB_VLT_TARGETS)): tb-vlt-build-$(build)))

$(TB_VLT_TARGETS): tb-vlt-%:
	@echo "verilator tb_$* seed $(call tb_seed,$*)"
	@$(call tb_vlt_dir,$(call tb_build,$*))/obj/V$(TB_TOP) +verilator+seed+$(call tb_seed,$*) \
	  +verilator+rand+reset+2 $(call tb_plusargs,$*) $(TB_VLT_PLUSARGS_$(call tb_test,$*)) \
	  > $(call tb_vlt_dir,$(call tb_build,$*))/$(call tb_test,$*)-$(call tb_seed,$*).log 2>&1 || { \
	  tail -n 40 $(call tb_vlt_dir,$(call tb_build,$*))/$(call tb_test,$*)-$(call tb_seed,$*).log; \
	  echo "FAIL tb_$*, log in $(call tb_vlt_dir,$(call tb_build,$*))/$(call tb_test,$*)-$(call tb_seed,$*).log"; \
	  $(call tb_known_fail,$*); }

TEST_PREPARE += $(addprefix tb-vlt-build-,$(TB_BUILDS))
TEST_TARGETS += $(TB_SIM_TARGETS) $(TB_SIM_RANDOM_TARGETS) $(TB_VLT_TARGETS)
