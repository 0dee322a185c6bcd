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
ifeq ($(strip $(PNR_HARD)),)
export CORE_UTILIZATION  ?= 45
endif
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# Repair pads hold to 20 ps rather than zero. Without the margin the input
# paths of tdpd_cap, met by the estimate, ended 5 ps short at BC after
# extraction.
export HOLD_SLACK_MARGIN  = 20

# The capture SRAMs take most of the unit's area, so the cells need room
# around them for the channels to the macro pins. Repair keeps 100 ps of
# setup in hand, because routing took up to 80 ps from the input paths that
# hold repair had padded against the long clock tree.
ifeq ($(DESIGN_NAME),tdpd_cap)
export CORE_UTILIZATION   = 35
export SETUP_SLACK_MARGIN = 100
endif

# The bank drives every coefficient of the actuator in parallel and takes the
# whole configuration (6,750 ports), which need a die edge longer than 45 %
# utilization gives.
ifeq ($(DESIGN_NAME),tdpd_coef)
export CORE_UTILIZATION = 28
endif

# The actuator's coefficient mask has 11,539 ports and few cells, so its die
# is sized by the edge that each side of the mask needs (276 um) rather than
# by its area.
ifeq ($(DESIGN_NAME),tdpd_act_coef)
export CORE_UTILIZATION = 0.45
endif

# The learning engine's array has 28,997 ports, twice what the edge of a die
# at 45 % holds with a pin on every second track. It takes a pin on every
# track and a lower utilization, so that its fixed edges (block_pins.tcl)
# hold their groups.
ifeq ($(DESIGN_NAME),tdpd_learn_array)
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif

# The 5,760 coefficient pins of the lane and of both sides of the mask, and
# the 4,512 pins of the gradient unit toward the array, take one edge each,
# a pin on every track.
ifneq ($(filter tdpd_act_lane tdpd_act_coef tdpd_learn_grad,$(DESIGN_NAME)),)
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif
# The lane's inputs go straight into registers. After routing, the clock tree
# of the lane with carry-save products took 23 ps more from the hold slack of
# such an input than repair had left, so repair pads hold to 40 ps there.
ifeq ($(DESIGN_NAME),tdpd_act_lane)
export CORE_UTILIZATION  = 40
export HOLD_SLACK_MARGIN = 40
endif

# The actuator and the learning engine laid out flat take the lane's
# utilization, which routed.
ifneq ($(filter tdpd_act tdpd_learn,$(DESIGN_NAME)),)
ifeq ($(strip $(PNR_HARD)),)
export CORE_UTILIZATION = 40
endif
endif

# -----------------------------------------------------------------------------
# Units with hard blocks
# -----------------------------------------------------------------------------
# The Makefile names the hard blocks (PNR_HARD) and the folder of their runs.
# The unit reads the abstract of each run and its timing model at each
# corner, and the die and the places of the blocks come from
# unit_floorplan.tcl. The grid is the platform's, without the blocks (unit_pdn.tcl).
ifneq ($(strip $(PNR_HARD)),)
export ADDITIONAL_LEFS    += $(foreach b,$(PNR_HARD),$(PNR_HARD_DIR)/$(b)/results/$(b).lef)
export WC_LIB_FILES       += $(foreach b,$(PNR_HARD),$(PNR_HARD_DIR)/$(b)/results/$(b)_WC.lib)
export BC_LIB_FILES       += $(foreach b,$(PNR_HARD),$(PNR_HARD_DIR)/$(b)/results/$(b)_BC.lib)
ifeq ($(PNR_BODY),1)
# The body alone (body_only.tcl) has the wires to its blocks as ports, some
# 22,000 in the learning engine and 12,000 in the actuator, whose body has
# few cells, so its die is sized by its edge, with a pin on every track.
export PRE_FLOORPLAN_TCL   = $(PNR_CONFIG_DIR)body_only.tcl
export CORE_UTILIZATION    = 10
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
ifeq ($(DESIGN_NAME),tdpd_act)
export CORE_UTILIZATION    = 5
endif
else
export ADDITIONAL_GDS      = $(foreach b,$(PNR_HARD),$(PNR_HARD_DIR)/$(b)/results/6_final.gds)
export PRE_FLOORPLAN_TCL   = $(PNR_CONFIG_DIR)unit_floorplan.tcl
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)unit_floorplan.tcl
export PDN_TCL             = $(PNR_CONFIG_DIR)unit_pdn.tcl
endif
endif

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
export PRE_IO_PLACEMENT_TCL  = $(PNR_CONFIG_DIR)block_pins.tcl
export PRE_CTS_TCL           = $(PNR_CONFIG_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)corner_report.tcl
