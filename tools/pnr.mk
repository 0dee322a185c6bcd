# =============================================================================
# pnr.mk : gatesyn netlist and laypnr layout of one unit
# =============================================================================

PNR_MARGIN  ?= 400
PNR_EFFORT  ?= 2
PNR_THREADS ?= 2
PNR_CORES   ?= 2
PNR_WRAP    ?=
PNR_TOOL    ?= /usr/local/bin/laypnr

# $(call pnr_synth,TOP,OUT) writes OUT/synth/TOP.v with PNR_MARGIN ps of
# setup uncertainty held back for layout
pnr_synth = \
  rm -rf $(2) && mkdir -p $(2)/synth && \
  gatesyn tools/synth_pnr.tcl $(CURDIR) $(CURDIR)/$(2)/synth $(1) $(PNR_THREADS) $(PNR_EFFORT) \
    $(PNR_MARGIN) > $(2)/synth/synth.log 2> $(2)/synth/synth.err \
    || { tail -20 $(2)/synth/synth.err; exit 1; }; \
  grep -E '\[FLOW-04[0-2]\]' $(2)/synth/synth.err >> $(2)/synth/synth.rpt

# $(call pnr_flow,TOP,OUT) runs the stock flow on laypnr from the netlist to
# the final report. The flow redoes synthesis unless make is told that the
# netlist and its SDC are old (-o).
pnr_flow = \
  mkdir -p $(2)/results && \
  cp $(2)/synth/$(1).v $(2)/results/1_2_yosys.v && \
  cp syn/pnr/tdpd_pnr.sdc $(2)/results/1_2_yosys.sdc && \
  start=$$(date +%s); \
  $(PNR_WRAP) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$(1) \
    PNR_DIR=$(CURDIR)/$(2) PNR_NETLIST=$(CURDIR)/$(2)/synth/$(1).v \
    LOG_DIR=$(CURDIR)/$(2)/logs OBJECTS_DIR=$(CURDIR)/$(2)/objects \
    REPORTS_DIR=$(CURDIR)/$(2)/reports RESULTS_DIR=$(CURDIR)/$(2)/results \
    OPENROAD_EXE=$(PNR_TOOL) NUM_CORES=$(PNR_CORES) \
    -o $(CURDIR)/$(2)/results/1_2_yosys.v -o $(CURDIR)/$(2)/results/1_2_yosys.sdc \
    finish > $(2)/flow.log 2>&1; status=$$?; \
  echo "wall seconds $$(( $$(date +%s) - start ))" > $(2)/run_time.rpt; \
  test $$status -eq 0 || { tail -30 $(2)/flow.log; exit 1; }

TOOL_VERSIONS += ; laypnr -version
