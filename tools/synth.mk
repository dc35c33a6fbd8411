# Synthesis at full size with gatesyn: make synth runs synth-flow and synth-host,
# one for each build, and synth-sfu for the stateful stage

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

# The stateful stage adds the 1R1W register file macros of its two-port RAM,
# and keeps its units
SYN_SFU_MACROS := $(SYN_MACROS) fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_SFU_UNITS := dem_sfu_ctr dem_sfu_mtr dem_sfu_cmd

# The stateful stage is built for 2,020 ps, 200 ps inside the SDC's clock, so
# that the tool keeps that margin rather than trade it for area, and keeps the
# register copies of its RTL. Its reports time against the SDC's 2,220 ps.
SYN_SFU_PERIOD ?= 2020
SYN_SFU_OPTIONS = $(if $(SYN_SFU_PERIOD),period $(SYN_SFU_PERIOD)) registers keep

# One run, then the report check, which fails on a missing report or section
# $(call synth_run,NAME,TOP,LIST,UNITS,MACROS[,SCRIPT OPTIONS])
synth_run = test -n "$(FLOW_HOME)" || { echo "FAIL synthesis: FLOW_HOME is not set"; exit 1; }; \
  mkdir -p $(SYN_DIR)/$(1) && \
  echo "synthesis of $(2), $(1) build, log in $(SYN_DIR)/$(1)/synth.log" && \
  start=$$(date +%s) && \
  { $(SYNTH) tools/synth.tcl top $(2) list $(3) sdc $(SYN_SDC) out $(SYN_DIR)/$(1) \
  threads $(SYN_THREADS) reset rst_n $(6) \
  $(addprefix keep ,$(4)) \
  $(addprefix lib ,$(SYN_STD_LIBS) $(foreach macro,$(5),$(SYN_LIB_DIR)/$(macro).lib)) \
  $(foreach pattern,$(SYN_DONT_USE),dont_use '$(pattern)') \
  > $(SYN_DIR)/$(1)/synth.log 2>&1 || { tail -n 30 $(SYN_DIR)/$(1)/synth.log; \
  echo "FAIL synthesis of the $(1) build, log in $(SYN_DIR)/$(1)/synth.log"; exit 1; }; } && \
  echo "synthesis took $$(( $$(date +%s) - start )) s" && \
  python3 $(SYN_CHECK) --reports $(SYN_DIR)/$(1) --top $(2) --macros $(5) --units $(4)

.PHONY: synth $(addprefix synth-,$(BUILDS)) synth-sfu

synth: $(addprefix synth-,$(BUILDS)) synth-sfu

$(addprefix synth-,$(BUILDS)): synth-%:
	@$(call synth_run,$*,$(TOP),rtl/$*.f,$(SYN_UNITS_$*),$(SYN_MACROS))

synth-sfu:
	@$(call synth_run,sfu,$(SFU_TOP),$(SFU_LIST),$(SYN_SFU_UNITS),$(SYN_SFU_MACROS),$(SYN_SFU_OPTIONS))
