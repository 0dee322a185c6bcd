# =============================================================================
# config.mk : layout settings of every unit for ASAP7
# =============================================================================
# The Makefile gives DESIGN_NAME, the netlist (PNR_NETLIST) and the run's
# folder (PNR_DIR), with logs, objects, reports and results below it.

export PLATFORM         = asap7
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PNR_CONFIG_DIR  := $(dir $(lastword $(MAKEFILE_LIST)))

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_CONFIG_DIR)tdpd_pnr.sdc

export WORK_HOME           = $(PNR_DIR)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The macros have one Liberty file each, so both corners read the same one.
MACRO_NAMES = fakeram7_64x256 fakeram_256x128 fakeram7_128x64 fakeram7_256x32 \
              fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# The capture SRAMs take most of the unit's area, so the cells need room
# around them for the channels to the macro pins.
ifeq ($(DESIGN_NAME),tdpd_cap)
export CORE_UTILIZATION = 35
endif

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
export PRE_CTS_TCL           = $(PNR_CONFIG_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)corner_report.tcl
