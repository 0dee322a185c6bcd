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

# $(call synth_run,TOP,OUT) synthesizes TOP and writes OUT/timing.rpt, to which
# it adds the path to the worst endpoint of each unit with its logic depth and
# the estimate of the layout
synth_run = \
  mkdir -p $(2) && \
  gatesyn tools/synth.tcl $(CURDIR) $(CURDIR)/$(2) $(1) $(SYNTH_THREADS) $(SYNTH_EFFORT) \
    > $(2)/synth.log 2> $(2)/synth.err || { tail -20 $(2)/synth.err; exit 1; }; \
  test -s $(2)/timing.rpt || { echo "synth: no timing report for $(1)"; exit 1; }; \
  { echo "worst path of each unit (logic depth in cells)"; \
    awk '/^=== worst path of /{unit=$$5; depth=0} \
         /^Endpoint /{end=$$2; sub(",$$","",end)} \
         /^Startpoint /{start=$$2; sub(",$$","",start)} \
         / -> /{depth++} \
         / slack \(/{printf "  %-12s %8.0f ps  %3d  %s -> %s\n", unit, $$1, depth - 1, start, end}' \
      $(2)/synth.log; \
    echo; echo "estimate of the layout"; \
    grep -E '\[FLOW-04[0-2]\]' $(2)/synth.err | sed 's/^Note: /  /'; } >> $(2)/timing.rpt

# $(call synth_line,NAME,OUT) is one line of the summary: cells, area, slack by
# the estimate of the layout, worst endpoint slack and negative endpoints
synth_line = \
  awk -v name=$(1) ' \
    /^cells [0-9]+, area/ {cells=$$2; sub(",","",cells); area=$$4} \
    /^endpoints with negative slack:/ {negative=$$5} \
    /^worst endpoints/ {getline; worst=$$1} \
    /FLOW-040/ {estimate="?"; \
                if (match($$0, /met with [0-9-]+ ps/)) estimate="+" substr($$0, RSTART+9, RLENGTH-12); \
                if (match($$0, /missed by [0-9-]+ ps/)) estimate="-" substr($$0, RSTART+10, RLENGTH-13)} \
    END {printf "%-12s %10s %12s %10s %10s %10s\n", name, cells, area, estimate, worst, negative}' \
    $(2)/timing.rpt

synth_header = printf "%-12s %10s %12s %10s %10s %10s\n" run cells "area (um2)" estimate worst negative

# $(call synth_verdict,OUT) fails on a missed clock or a clock out of reach
synth_verdict = \
  grep -q 'FLOW-040.* is met ' $(1)/synth.err || { echo "synth: $(1) misses the clock"; exit 1; }; \
  ! grep -q 'FLOW-042' $(1)/synth.err || { echo "synth: $(1) has the clock out of reach"; exit 1; }
