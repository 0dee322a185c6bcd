# =============================================================================
# tools.mk : commands of the simulator and the synthesis lint
# =============================================================================

SIM_SEED  ?= 1
SIM_CACHE ?= $(BUILD)/sim-cache

# $(call sim_run,FILELISTS,TOP,PLUSARGS,LOG)
sim_run = poppy sim $(foreach f,$(1),-f $(f)) --top $(2) --seed $(SIM_SEED) \
          --cache $(SIM_CACHE) --timescale 1ps/1ps $(3) > $(4) 2>&1

# $(call sim_run_random,FILELISTS,TOP,PLUSARGS,LOG,DUT)
sim_run_random = poppy sim $(foreach f,$(1),-f $(f)) --top $(2) --seed $(SIM_SEED) \
                 --cache $(SIM_CACHE) --timescale 1ps/1ps --two-state=random:$(SIM_SEED) \
                 --two-state-module $(5) $(3) > $(4) 2>&1

# $(call elab_run,FILELIST,TOP,LOG)
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) > $(3) 2>&1

TOOL_VERSIONS = poppy --version; gatesyn --version

TOOLS_CHECK = for t in poppy gatesyn; do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# -----------------------------------------------------------------------------
# Synthesis and timing
# -----------------------------------------------------------------------------
SYNTH_THREADS ?= 3
SYNTH_EFFORT  ?= 2

# $(call synth_run,TOP,OUT)
synth_run = gatesyn tools/synth.tcl $(CURDIR) $(CURDIR)/$(2) $(1) $(SYNTH_THREADS) $(SYNTH_EFFORT) \
            > $(2)/synth.log 2> $(2)/synth.err

# $(call synth_check,OUT) adds the paths and the estimate to OUT/timing.rpt and
# fails on a missed clock, a clock out of reach or a negative endpoint
synth_check = \
  test -s $(1)/timing.rpt || { echo "synth: no timing report"; exit 1; }; \
  { echo; echo "worst path of each unit (logic depth in cells)"; \
    awk '/^=== worst path of /{unit=$$5; depth=0} \
         /^Endpoint /{end=$$2; sub(",$$","",end)} \
         /^Startpoint /{start=$$2; sub(",$$","",start)} \
         / -> /{depth++} \
         / slack \(/{printf "  %-12s %8.0f ps  %3d  %s -> %s\n", unit, $$1, depth - 1, start, end}' \
      $(1)/synth.log; \
    echo; echo "whole design, by the estimate of the layout"; \
    grep -E '\[FLOW-04[0-2]\]' $(1)/synth.err | sed 's/^Note: /  /'; } >> $(1)/timing.rpt; \
  cat $(1)/timing.rpt; \
  grep -q 'FLOW-040.* is met ' $(1)/synth.err || { echo "synth: the clock is missed"; exit 1; }; \
  ! grep -q 'FLOW-042' $(1)/synth.err || { echo "synth: the clock is out of reach"; exit 1; }; \
  grep -q '^endpoints with negative slack: 0 ' $(1)/timing.rpt || { echo "synth: negative slack"; exit 1; }
