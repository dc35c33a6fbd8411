# Gate-level runs: the layout-size netlist of each build and of the stateful
# stage runs its smoke test from X, with the kit's cell models and our macro
# models

GLS_TEST := smoke
GLS_SEED := 1
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v) $(GLS_CELL_DIR)/empty.v

.PHONY: gls $(addprefix gls-,$(BUILDS)) gls-sfu

gls: $(addprefix gls-,$(BUILDS)) gls-sfu

$(addprefix gls-,$(BUILDS)): gls-%: $(PNR_DIR)/%/syn/$(TOP).v
	@test -n "$(FLOW_HOME)" || { echo "FAIL gls-$*: FLOW_HOME is not set"; exit 1; }
	@$(call sim_run,gls_$*,dv/gls/gls_$*.f,$(TB_TOP),$(GLS_SEED),+TEST=$(GLS_TEST) +SEED=$(GLS_SEED),$(SIM_NETLIST_OPTIONS) $(PNR_DIR)/$*/syn/$(TOP).v $(MACRO_MODELS) $(GLS_CELL_MODELS))
	@$(call tb_passed,$*-$(GLS_TEST)-$(GLS_SEED),gls_$*)
	@grep -h "^gls: control outputs checked" $(BUILD)/sim/gls_$*/run.log || { \
	  echo "FAIL gls-$*: no X check of the control outputs in $(BUILD)/sim/gls_$*/run.log"; exit 1; }

gls-sfu: $(call pnr_netlist,sfu)
	@test -n "$(FLOW_HOME)" || { echo "FAIL gls-sfu: FLOW_HOME is not set"; exit 1; }
	@$(call sim_run,gls_sfu,dv/gls/gls_sfu.f,$(SFU_TB_TOP),$(GLS_SEED),+TEST=$(GLS_TEST) +SEED=$(GLS_SEED),$(SIM_NETLIST_OPTIONS) $(call pnr_netlist,sfu) $(MACRO_MODELS) $(GLS_CELL_MODELS))
	@$(call sfu_passed,$(GLS_TEST)-$(GLS_SEED),gls_sfu)
	@grep -h "^gls: control outputs checked" $(BUILD)/sim/gls_sfu/run.log || { \
	  echo "FAIL gls-sfu: no X check of the control outputs in $(BUILD)/sim/gls_sfu/run.log"; exit 1; }
