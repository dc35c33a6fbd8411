# Layout on ASAP7 of one build (DEM_BUILD = flow or host) at 256 buckets per
# way, or of the stateful stage (DEM_BUILD = sfu) at 1,024 counters and meters

DEM_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

ifeq ($(filter flow host sfu,$(DEM_BUILD)),)
  $(error DEM_BUILD must be flow, host or sfu)
endif

DEM_DESIGN_flow = dem_top
DEM_DESIGN_host = dem_top
DEM_DESIGN_sfu = dem_sfu_top

export PLATFORM = asap7
export DESIGN_NAME = $(DEM_DESIGN_$(DEM_BUILD))
export DESIGN_NICKNAME = dem_$(DEM_BUILD)
export SDC_FILE = $(DEM_PNR_DIR)/dem.sdc

# Memory macros that the RAM wrappers pick at this size (see Synthesis,
# Memories and Stateful stage). The stage's counter and meter state memories
# are 1R1W register files, and its meter configuration memory is single-port.
DEM_MACROS_flow = fakeram7_256x32 fakeram_256x64
DEM_MACROS_host = fakeram7_256x32 fakeram_256x128
DEM_MACROS_sfu = fakeregfile_128x64 fakeram_256x128
export ADDITIONAL_LEFS = $(foreach macro,$(DEM_MACROS_$(DEM_BUILD)),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DEM_MACROS_$(DEM_BUILD)),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.60

# Repair every failing end, and keep a little hold margin for the route
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# Hooks: the register file macros' pins are reached from outside, the reset
# is timed from the clock tree on, and the final report writes the figures
# per corner
export POST_MACRO_PLACE_TCL = $(DEM_PNR_DIR)/regfile_access.tcl
export PRE_CTS_TCL = $(DEM_PNR_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(DEM_PNR_DIR)/signoff.tcl
