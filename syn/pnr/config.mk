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

# Repair pads hold to 20 ps rather than zero. Without the margin the input
# paths of tdpd_cap, met by the estimate, ended 5 ps short at BC after
# extraction.
export HOLD_SLACK_MARGIN  = 20

# The capture SRAMs take most of the unit's area, so the cells need room
# around them for the channels to the macro pins.
ifeq ($(DESIGN_NAME),tdpd_cap)
export CORE_UTILIZATION = 35
endif

# The bank drives every coefficient of the actuator in parallel (6,511 ports),
# which need a die edge longer than 45 % utilization gives.
ifeq ($(DESIGN_NAME),tdpd_coef)
export CORE_UTILIZATION = 30
endif

# The actuator's coefficient mask has 11,539 ports and few cells, so its die
# is sized by the edge that the ports need (1,108 um) rather than by its area.
ifeq ($(DESIGN_NAME),tdpd_act_coef)
export CORE_UTILIZATION = 0.6
endif

# The learning engine's array has 28,997 ports, twice what the edge of a die
# at 45 % holds with a pin on every second track. It takes a pin on every
# track and a lower utilization.
ifeq ($(DESIGN_NAME),tdpd_learn_array)
export CORE_UTILIZATION = 30
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
export PRE_CTS_TCL           = $(PNR_CONFIG_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)corner_report.tcl
