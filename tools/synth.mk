# Synthesis of each build at full size with gatesyn: make synth, synth-flow, synth-host

SYN_DIR ?= $(BUILD)/syn
SYN_THREADS ?= 8
SYN_SDC := syn/dem.sdc
SYN_CHECK := tools/check_synth_reports.py

# ASAP7 slow corner RVT cells, then the macros' libraries
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_STD_LIBS = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS := fakeram7_2048x39 fakeram7_256x32 fakeram_256x64 fakeram_256x128
SYN_MACRO_LIBS = $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)

# The platform's own list of cells that layout does not take
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units kept as modules, so that their cells can be counted apart. The learn
# unit is kept once the top instantiates it.
SYN_UNITS := dem_hash dem_bkt dem_key dem_upd dem_cmd dem_mig
SYN_UNITS_flow = $(SYN_UNITS) \
  $(shell grep -Eqs '^\s*dem_lrn\b' rtl/$(TOP).v && echo dem_lrn)
SYN_UNITS_host = $(SYN_UNITS)

.PHONY: synth $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synthesis: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_DIR)/$*
	@echo "synthesis of $(TOP), $* build, log in $(SYN_DIR)/$*/synth.log"
	@start=$$(date +%s); \
	$(SYNTH) tools/synth.tcl top $(TOP) list rtl/$*.f sdc $(SYN_SDC) out $(SYN_DIR)/$* \
	  threads $(SYN_THREADS) reset rst_n \
	  $(addprefix keep ,$(SYN_UNITS_$*)) \
	  $(addprefix lib ,$(SYN_STD_LIBS) $(SYN_MACRO_LIBS)) \
	  $(foreach pattern,$(SYN_DONT_USE),dont_use '$(pattern)') \
	  > $(SYN_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(SYN_DIR)/$*/synth.log; \
	  echo "FAIL synthesis of the $* build, log in $(SYN_DIR)/$*/synth.log"; exit 1; }; \
	echo "synthesis took $$(( $$(date +%s) - start )) s"
	@python3 $(SYN_CHECK) --reports $(SYN_DIR)/$* --top $(TOP) --macros $(SYN_MACROS) \
	  --units $(SYN_UNITS_$*)
