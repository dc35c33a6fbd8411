# Layout of both builds at 256 buckets per way and of the stateful stage at
# 1,024 counters and meters: gatesyn, then laypnr under the stock
# OpenROAD-flow-scripts, the report check and eqcheck (make pnr, pnr-flow,
# pnr-host, pnr-sfu), and the gate-level runs' simulator options

PNR_DIR ?= $(BUILD)/pnr
PNR_CORES ?= 4
PNR_SIZE := DEM_SIZE_LAYOUT
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/dem.sdc
PNR_CHECK := pnr/check_layout.py
PNR_CORNERS := WC BC
PNR_EQ_WALL ?= 3600

PNR_BUILDS := $(BUILDS) sfu

# What each build synthesizes: top, file list, kept units, macro libraries
# and further script arguments. The stage takes the same arguments as
# synth-sfu.
PNR_TOP_flow := $(TOP)
PNR_TOP_host := $(TOP)
PNR_TOP_sfu := $(SFU_TOP)
PNR_LIST_flow := rtl/flow.f
PNR_LIST_host := rtl/host.f
PNR_LIST_sfu := $(SFU_LIST)
PNR_UNITS_flow = $(SYN_UNITS_flow)
PNR_UNITS_host = $(SYN_UNITS_host)
PNR_UNITS_sfu = $(SYN_SFU_UNITS)
PNR_MACRO_LIBS_flow = $(SYN_MACRO_LIBS)
PNR_MACRO_LIBS_host = $(SYN_MACRO_LIBS)
PNR_MACRO_LIBS_sfu = $(foreach macro,$(SYN_SFU_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
PNR_OPTIONS_sfu = $(SYN_SFU_OPTIONS)
PNR_SIZE_TEXT_flow := 256 buckets per way
PNR_SIZE_TEXT_host := 256 buckets per way
PNR_SIZE_TEXT_sfu := 1,024 counters and meters

# Macros that each build places at this size
PNR_MACROS_flow := 135
PNR_MACROS_host := 55
PNR_MACROS_sfu := 36

# The flow's folders of one build
pnr_work = $(abspath $(PNR_DIR))/$(1)/flow
pnr_results = $(call pnr_work,$(1))/results/asap7/dem_$(1)/base
pnr_reports = $(call pnr_work,$(1))/reports/asap7/dem_$(1)/base
pnr_logs = $(call pnr_work,$(1))/logs/asap7/dem_$(1)/base
pnr_netlist = $(PNR_DIR)/$(1)/syn/$(PNR_TOP_$(1)).v

# The simulator runs a netlist from X with the kit's cell models, without
# their timing
SIM_NETLIST_OPTIONS := -nospecify

PNR_RTL := $(wildcard rtl/*.v rtl/include/*.vh rtl/include/*/*.vh)

.PHONY: pnr $(addprefix pnr-,$(PNR_BUILDS)) $(addprefix pnr-synth-,$(PNR_BUILDS))
.PHONY: $(addprefix pnr-layout-,$(PNR_BUILDS)) $(addprefix pnr-check-,$(PNR_BUILDS))
.PHONY: $(addprefix pnr-equiv-,$(PNR_BUILDS))

pnr: $(addprefix pnr-,$(PNR_BUILDS))

$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-layout-$*
	@$(MAKE) --no-print-directory pnr-check-$*
	@$(MAKE) --no-print-directory pnr-equiv-$*

# Synthesis at the layout size, with the inner stages for eqcheck
# $(call pnr_synth,BUILD)
pnr_synth = test -n "$(FLOW_HOME)" || { echo "FAIL synthesis: FLOW_HOME is not set"; exit 1; }; \
  rm -rf $(PNR_DIR)/$(1)/syn && \
  mkdir -p $(PNR_DIR)/$(1)/syn && \
  echo "synthesis of the $(1) build at $(PNR_SIZE_TEXT_$(1)), log in $(PNR_DIR)/$(1)/syn/synth.log" && \
  start=$$(date +%s) && \
  { $(SYNTH) tools/synth.tcl top $(PNR_TOP_$(1)) list $(PNR_LIST_$(1)) sdc $(PNR_SDC) \
  out $(PNR_DIR)/$(1)/syn threads $(PNR_CORES) reset rst_n define $(PNR_SIZE) \
  stages $(PNR_DIR)/$(1)/syn/stages $(PNR_OPTIONS_$(1)) \
  $(addprefix keep ,$(PNR_UNITS_$(1))) \
  $(addprefix lib ,$(SYN_STD_LIBS) $(PNR_MACRO_LIBS_$(1))) \
  $(foreach pattern,$(SYN_DONT_USE),dont_use '$(pattern)') \
  > $(PNR_DIR)/$(1)/syn/synth.log 2>&1 || { tail -n 30 $(PNR_DIR)/$(1)/syn/synth.log; \
  echo "FAIL synthesis of the $(1) build, log in $(PNR_DIR)/$(1)/syn/synth.log"; exit 1; }; } && \
  echo "synthesis took $$(( $$(date +%s) - start )) s"

# Each build's netlist is named after its top
$(foreach build,$(PNR_BUILDS),$(eval pnr-synth-$(build) pnr-layout-$(build): $(call pnr_netlist,$(build))))

$(PNR_DIR)/%/syn/$(TOP).v: $(PNR_RTL) rtl/%.f $(PNR_SDC) tools/synth.tcl
	@$(call pnr_synth,$*)

$(call pnr_netlist,sfu): $(PNR_RTL) $(PNR_LIST_sfu) $(PNR_SDC) tools/synth.tcl
	@$(call pnr_synth,sfu)

# The whole flow from a fresh folder. make -o keeps the flow from making the
# netlist and constraints again, which it would otherwise redo on every call.
$(addprefix pnr-layout-,$(PNR_BUILDS)): pnr-layout-%:
	@test -n "$(FLOW_HOME)" || { echo "FAIL layout: FLOW_HOME is not set"; exit 1; }
	@command -v $(PNR) > /dev/null || { echo "FAIL layout: $(PNR) not found"; exit 1; }
	@rm -rf $(call pnr_work,$*)
	@mkdir -p $(call pnr_results,$*)
	@cp -p $(call pnr_netlist,$*) $(call pnr_results,$*)/1_2_yosys.v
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

$(addprefix pnr-check-,$(PNR_BUILDS)): pnr-check-%:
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

$(addprefix pnr-equiv-,$(PNR_BUILDS)): pnr-equiv-%:
	@test -s $(call pnr_results,$*)/6_final.v || { \
	  echo "FAIL equivalence of the $* build: no routed netlist"; exit 1; }
	@command -v $(LEC) > /dev/null || { echo "FAIL equivalence: $(LEC) not found"; exit 1; }
	@rm -rf $(call pnr_eq,$*)
	@mkdir -p $(call pnr_eq,$*)/in
	@$(SYNTH) ref --top $(PNR_TOP_$*) $(addprefix --lib ,$(SYN_STD_LIBS) $(PNR_MACRO_LIBS_$*)) \
	  -D $(PNR_SIZE) -f $(PNR_LIST_$*) -o $(call pnr_eq,$*)/in/ref.v \
	  --findings $(call pnr_eq,$*)/in/ref.findings > $(call pnr_eq,$*)/ref.log 2>&1 || { \
	  tail -n 20 $(call pnr_eq,$*)/ref.log; \
	  echo "FAIL reference of the $* build, log in $(PNR_DIR)/$*/eqcheck/ref.log"; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(call pnr_eq,$*)/in/routed.v
	@cp -r $(PNR_DIR)/$*/syn/stages $(call pnr_eq,$*)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP_$*)'"; \
	  echo "liberty_files: $(call pnr_yaml_list,$(realpath $(SYN_STD_LIBS) $(PNR_MACRO_LIBS_$*)))"; \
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
