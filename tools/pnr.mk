# =============================================================================
# pnr.mk : gatesyn netlist and laypnr layout of one unit
# =============================================================================

PNR_MARGIN  ?= 400
PNR_EFFORT  ?= 2
PNR_THREADS ?= 2
PNR_CORES   ?= 2
PNR_WRAP    ?=
PNR_TOOL    ?= /usr/local/bin/laypnr

# NAME=VALUE overrides of the top's parameters, for a module laid out at the
# parameters its parent gives it
PNR_PARAMETERS ?=

# constraints of the run
PNR_SDC ?= syn/pnr/tdpd_pnr.sdc

# Modules kept as hard blocks, each read from the abstract of its own run in
# build/pnr/MODULE (MODULE.lef, MODULE_WC.lib, MODULE_BC.lib, 6_final.gds)
PNR_HARD ?=
PNR_HARD_DIR = $(abspath $(BUILD))/pnr

# Flow targets of a run. A sub-block run adds its abstract for the unit.
PNR_TARGETS ?= finish

# 1 for a run of a unit's body logic alone, with its hard blocks removed
PNR_BODY ?=

# $(call pnr_synth,TOP,OUT) writes OUT/synth/TOP.v with PNR_MARGIN ps of
# setup uncertainty held back for layout, and the hard blocks as instances
pnr_synth = \
  rm -rf $(2) && mkdir -p $(2)/synth && \
  gatesyn tools/synth_pnr.tcl $(CURDIR) $(abspath $(2))/synth $(1) $(PNR_THREADS) $(PNR_EFFORT) \
    $(PNR_MARGIN) $(PNR_PARAMETERS) $(foreach b,$(PNR_HARD),-hard $(b) $(PNR_HARD_DIR)/$(b)/results/$(b)_WC.lib) \
    > $(2)/synth/synth.log 2> $(2)/synth/synth.err \
    || { tail -20 $(2)/synth/synth.err; exit 1; }; \
  grep -E '\[FLOW-04[0-2]\]' $(2)/synth/synth.err >> $(2)/synth/synth.rpt

# $(call pnr_flow,TOP,OUT) runs the stock flow on laypnr from the netlist to
# the final report. The flow redoes synthesis unless make is told that the
# netlist and its SDC are old (-o).
pnr_flow = \
  mkdir -p $(2)/results && \
  cp $(2)/synth/$(1).v $(2)/results/1_2_yosys.v && \
  cp $(PNR_SDC) $(2)/results/1_2_yosys.sdc && \
  $(PNR_WRAP) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$(1) \
    PNR_DIR=$(abspath $(2)) PNR_NETLIST=$(abspath $(2))/synth/$(1).v \
    PNR_HARD="$(PNR_HARD)" PNR_HARD_DIR=$(PNR_HARD_DIR) PNR_BODY=$(PNR_BODY) \
    LOG_DIR=$(abspath $(2))/logs OBJECTS_DIR=$(abspath $(2))/objects \
    REPORTS_DIR=$(abspath $(2))/reports RESULTS_DIR=$(abspath $(2))/results \
    SDC_FILE=$(CURDIR)/$(PNR_SDC) OPENROAD_EXE=$(PNR_TOOL) NUM_CORES=$(PNR_CORES) \
    -o $(abspath $(2))/results/1_2_yosys.v -o $(abspath $(2))/results/1_2_yosys.sdc \
    $(PNR_TARGETS) > $(2)/flow.log 2>&1 || { tail -30 $(2)/flow.log; exit 1; }

# $(call pnr_hard_check,NAME) fails unless hard block NAME has its abstract
pnr_hard_check = \
  for f in $(1).lef $(1)_WC.lib $(1)_BC.lib 6_final.gds; do \
    test -s $(PNR_HARD_DIR)/$(1)/results/$$f || { echo "pnr: no $$f in $(BUILD)/pnr/$(1)"; exit 1; }; \
  done

TOOL_VERSIONS += ; laypnr -version
