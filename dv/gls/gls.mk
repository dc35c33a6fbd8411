# Gate-level runs: the layout-size netlist of each build runs the smoke test
# from X, with the kit's cell models and our macro models

GLS_TEST := smoke
GLS_SEED := 1
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v) $(GLS_CELL_DIR)/empty.v

.PHONY: gls $(addprefix gls-,$(BUILDS))

gls: $(addprefix gls-,$(BUILDS))

$(addprefix gls-,$(BUILDS)): gls-%: $(PNR_DIR)/%/syn/$(TOP).v
	@test -n "$(FLOW_HOME)" || { echo "FAIL gls-$*: FLOW_HOME is not set"; exit 1; }
	@$(call sim_run,gls_$*,dv/gls/gls_$*.f,$(TB_TOP),$(GLS_SEED),+TEST=$(GLS_TEST) +SEED=$(GLS_SEED),$(SIM_NETLIST_OPTIONS) $(PNR_DIR)/$*/syn/$(TOP).v $(MACRO_MODELS) $(GLS_CELL_MODELS))
	@$(call tb_passed,$*-$(GLS_TEST)-$(GLS_SEED),gls_$*)
	@grep -h "^gls: control outputs checked" $(BUILD)/sim/gls_$*/run.log || { \
	  echo "FAIL gls-$*: no X check of the control outputs in $(BUILD)/sim/gls_$*/run.log"; exit 1; }
