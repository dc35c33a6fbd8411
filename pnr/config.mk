# Layout of one build (DEM_BUILD = flow or host) at 256 buckets per way on ASAP7

DEM_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

ifeq ($(filter flow host,$(DEM_BUILD)),)
  $(error DEM_BUILD must be flow or host)
endif

export PLATFORM = asap7
export DESIGN_NAME = dem_top
export DESIGN_NICKNAME = dem_$(DEM_BUILD)
export SDC_FILE = $(DEM_PNR_DIR)/dem.sdc

# Memory macros that the RAM wrapper picks at this size (see Synthesis,
# Memories)
DEM_MACROS_flow = fakeram7_256x32 fakeram_256x64
DEM_MACROS_host = fakeram7_256x32 fakeram_256x128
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

# Hooks: the reset is timed from the clock tree on, and the final report
# writes the figures per corner
export PRE_CTS_TCL = $(DEM_PNR_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(DEM_PNR_DIR)/signoff.tcl
