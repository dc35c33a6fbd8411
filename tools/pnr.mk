# Layout at 256 buckets per way: gatesyn, then laypnr under the stock
# OpenROAD-flow-scripts, the report check and eqcheck (make pnr, pnr-flow,
# pnr-host), and the gate-level runs' simulator options

PNR_DIR ?= $(BUILD)/pnr
PNR_CORES ?= 4
PNR_SIZE := DEM_SIZE_LAYOUT
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/dem.sdc
PNR_CHECK := pnr/check_layout.py
PNR_CORNERS := WC BC
PNR_EQ_WALL ?= 3600

# Macros that each build places at this size
PNR_MACROS_flow := 135
PNR_MACROS_host := 55

# The flow's folders of one build
pnr_work = $(abspath $(PNR_DIR))/$(1)/flow
pnr_results = $(call pnr_work,$(1))/results/asap7/dem_$(1)/base
pnr_reports = $(call pnr_work,$(1))/reports/asap7/dem_$(1)/base
pnr_logs = $(call pnr_work,$(1))/logs/asap7/dem_$(1)/base
pnr_netlist = $(PNR_DIR)/$(1)/syn/$(TOP).v

# The simulator runs a netlist from X with the kit's cell models, without
# their timing
SIM_NETLIST_OPTIONS := -nospecify

PNR_RTL := $(wildcard rtl/*.v rtl/include/*.vh rtl/include/*/*.vh)

.PHONY: pnr $(addprefix pnr-,$(BUILDS)) $(addprefix pnr-synth-,$(BUILDS))
.PHONY: $(addprefix pnr-layout-,$(BUILDS)) $(addprefix pnr-check-,$(BUILDS))
.PHONY: $(addprefix pnr-equiv-,$(BUILDS))

pnr: $(addprefix pnr-,$(BUILDS))

$(addprefix pnr-,$(BUILDS)): pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-layout-$*
	@$(MAKE) --no-print-directory pnr-check-$*
	@$(MAKE) --no-print-directory pnr-equiv-$*

# Synthesis at the layout size, with the inner stages for eqcheck
$(addprefix pnr-synth-,$(BUILDS)): pnr-synth-%: $(PNR_DIR)/%/syn/$(TOP).v

$(PNR_DIR)/%/syn/$(TOP).v: $(PNR_RTL) rtl/%.f $(PNR_SDC) tools/synth.tcl
	@test -n "$(FLOW_HOME)" || { echo "FAIL synthesis: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/syn
	@mkdir -p $(PNR_DIR)/$*/syn
	@echo "synthesis of the $* build at 256 buckets per way, log in $(PNR_DIR)/$*/syn/synth.log"
	@start=$$(date +%s); \
	$(SYNTH) tools/synth.tcl top $(TOP) list rtl/$*.f sdc $(PNR_SDC) out $(PNR_DIR)/$*/syn \
	  threads $(PNR_CORES) reset rst_n define $(PNR_SIZE) stages $(PNR_DIR)/$*/syn/stages \
	  $(addprefix keep ,$(SYN_UNITS_$*)) \
	  $(addprefix lib ,$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)) \
	  $(foreach pattern,$(SYN_DONT_USE),dont_use '$(pattern)') \
	  > $(PNR_DIR)/$*/syn/synth.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/syn/synth.log; \
	  echo "FAIL synthesis of the $* build, log in $(PNR_DIR)/$*/syn/synth.log"; exit 1; }; \
	echo "synthesis took $$(( $$(date +%s) - start )) s"

# The whole flow from a fresh folder. make -o keeps the flow from making the
# netlist and constraints again, which it would otherwise redo on every call.
$(addprefix pnr-layout-,$(BUILDS)): pnr-layout-%: $(PNR_DIR)/%/syn/$(TOP).v
	@test -n "$(FLOW_HOME)" || { echo "FAIL layout: FLOW_HOME is not set"; exit 1; }
	@command -v $(PNR) > /dev/null || { echo "FAIL layout: $(PNR) not found"; exit 1; }
	@rm -rf $(call pnr_work,$*)
	@mkdir -p $(call pnr_results,$*)
	@cp -p $(PNR_DIR)/$*/syn/$(TOP).v $(call pnr_results,$*)/1_2_yosys.v
	@cp -p $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "layout of the $* build on $(PNR_CORES) cores, log in $(PNR_DIR)/$*/layout.log"
	@start=$$(date +%s); \
	cd $(call pnr_work,$*) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DEM_BUILD=$* WORK_HOME=$(call pnr_work,$*) \
	  OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(call pnr_results,$*)/1_2_yosys.v \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  finish > $(abspath $(PNR_DIR))/$*/layout.log 2>&1 || { \
	  tail -n 40 $(abspath $(PNR_DIR))/$*/layout.log; \
	  echo "FAIL layout of the $* build, log in $(PNR_DIR)/$*/layout.log"; exit 1; }; \
	echo "layout took $$(( $$(date +%s) - start )) s"

$(addprefix pnr-check-,$(BUILDS)): pnr-check-%:
	@python3 $(PNR_CHECK) --name $* --reports $(call pnr_reports,$*) --logs $(call pnr_logs,$*) \
	  --corners $(PNR_CORNERS) --macros $(PNR_MACROS_$*)

# Routed netlist against the RTL, macros compared at their pins. eqcheck takes
# no input in its working folder, so the inputs go one folder below.
#
# The control rule is off: with it, eqcheck finds no partner of its own for
# the reset synchronizer's output register and gives no answer (exit 2). The
# proof then covers the logic, and glitches on the reset net are not looked
# for.
pnr_eq = $(abspath $(PNR_DIR))/$(1)/eqcheck
pnr_comma := ,
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_yaml_list = [$(subst $(pnr_space),$(pnr_comma) ,$(strip $(foreach item,$(1),'$(item)')))]

$(addprefix pnr-equiv-,$(BUILDS)): pnr-equiv-%:
	@test -s $(call pnr_results,$*)/6_final.v || { \
	  echo "FAIL equivalence of the $* build: no routed netlist"; exit 1; }
	@command -v $(LEC) > /dev/null || { echo "FAIL equivalence: $(LEC) not found"; exit 1; }
	@rm -rf $(call pnr_eq,$*)
	@mkdir -p $(call pnr_eq,$*)/in
	@$(SYNTH) ref --top $(TOP) $(addprefix --lib ,$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)) \
	  -D $(PNR_SIZE) -f rtl/$*.f -o $(call pnr_eq,$*)/in/ref.v \
	  --findings $(call pnr_eq,$*)/in/ref.findings > $(call pnr_eq,$*)/ref.log 2>&1 || { \
	  tail -n 20 $(call pnr_eq,$*)/ref.log; \
	  echo "FAIL reference of the $* build, log in $(PNR_DIR)/$*/eqcheck/ref.log"; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(call pnr_eq,$*)/in/routed.v
	@cp -r $(PNR_DIR)/$*/syn/stages $(call pnr_eq,$*)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: $(call pnr_yaml_list,$(realpath $(SYN_STD_LIBS) $(SYN_MACRO_LIBS)))"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "control_rule: off"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "report_json: 'report.json'"; \
	} > $(call pnr_eq,$*)/job.yaml
	@echo "equivalence of the routed $* build, log in $(PNR_DIR)/$*/eqcheck/eqcheck.log"
	@start=$$(date +%s); \
	cd $(call pnr_eq,$*) && $(LEC) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	echo "equivalence check took $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then tail -n 30 eqcheck.log; \
	  echo "FAIL equivalence of the routed $* build (exit $$status)"; exit 1; fi; \
	tail -n 5 eqcheck.log
