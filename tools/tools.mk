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

# Log lines of a compile or elaboration error, and of a failed check,
# assertion or $fatal at run time, as Python regular expressions
SIM_BUILD_ERROR := ^[^ ]+:[0-9]+: error:|^poppy: error:
SIM_RUN_FAILURE := ^(ERROR|FATAL):

# $(call elab_run,FILELIST,TOP,LOG)
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) > $(3) 2>&1

TOOL_VERSIONS = poppy --version; gatesyn --version; eqcheck --version

TOOLS_CHECK = for t in poppy gatesyn; do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# -----------------------------------------------------------------------------
# Synthesis and timing
# -----------------------------------------------------------------------------
SYNTH_THREADS ?= 3
SYNTH_EFFORT  ?= 2

# $(call synth_run,TOP,OUT[,STAGES]) synthesizes TOP and writes OUT/timing.rpt,
# to which it adds the path to the worst endpoint of each unit with its logic
# depth and the estimate of the layout. With STAGES it also writes the stages
# and the reference for the equivalence check.
synth_run = \
  mkdir -p $(2) && \
  gatesyn tools/synth.tcl $(CURDIR) $(abspath $(2)) $(1) $(SYNTH_THREADS) $(SYNTH_EFFORT) $(if $(3),$(abspath $(3))) \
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

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# Cell and macro models are functional only: specify blocks are off, so the
# netlist runs without delays and starts from unknown register state.
GATE_THREADS ?= 4
CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS    = $(wildcard $(CELL_MODEL_DIR)/*RVT*.v) $(CELL_MODEL_DIR)/empty.v

# $(call gate_sim_run,FILELISTS,TOP,PLUSARGS,LOG)
gate_sim_run = poppy sim $(foreach f,$(1),-f $(f)) --top $(2) --seed $(SIM_SEED) \
               --cache $(SIM_CACHE) --timescale 1ps/1ps --threads $(GATE_THREADS) \
               -nospecify $(3) > $(4) 2>&1

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# The reference and the netlist lie in DIR/in, one folder below the folder the
# check runs in, because the checker refuses inputs in its own folder and
# paths through a symbolic link.
EQ_THREADS ?= 4
EQ_WALL    ?= 3600
EQ_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS     = $(EQ_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(EQ_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(EQ_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(EQ_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(EQ_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
              $(EQ_MACRO_LIBS)
EQ_MACRO_LIBS = $(EQ_LIB_DIR)/fakeram7_64x256.lib \
              $(EQ_LIB_DIR)/fakeram_256x128.lib \
              $(EQ_LIB_DIR)/fakeram7_128x64.lib \
              $(EQ_LIB_DIR)/fakeram7_256x32.lib \
              $(EQ_LIB_DIR)/fakeregfile_64x64.lib
# physical cells of a routed netlist, which have no function
EQ_IGNORED  = TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R DECAPx1_ASAP7_75t_R \
              DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

# $(call eq_reference,TOP,ROOT,OUT[,PARAMETERS[,HARD]]) writes OUT/TOP.ref.v
# from the sources of ROOT/rtl/tdpd.f, read as synthesis reads them, with the
# macros as boxes. PARAMETERS is a shell word that holds NAME=VALUE overrides
# of the top's parameters, and HARD one that holds the modules laid out as
# hard blocks, which are boxes too, each separated by spaces.
eq_reference = \
  gatesyn ref --top $(1) $(foreach l,$(EQ_MACRO_LIBS),--lib $(l)) \
    $(if $(4),$$(for p in $(4); do printf -- '-G %s ' "$$p"; done)) \
    $(if $(5),$$(for m in $(5); do printf -- '--blackbox %s ' "$$m"; done)) \
    --ignore-assertions -D TDPD_ASAP7_MACROS --findings $(3)/$(1).ref.findings -o $(3)/$(1).ref.v \
    $$(grep -v -e '^ *//' -e '^ *\#' -e '^ *$$' $(2)/rtl/tdpd.f | sed 's|^|$(2)/|') > $(3)/ref.log 2>&1 \
    || { tail -20 $(3)/ref.log; exit 1; }

eq_list = [$(subst $() ,$(comma) ,$(foreach w,$(1),'$(w)'))]
comma  := ,

# $(call eq_job,DIR,TOP,NETLIST,HINTS) writes DIR/job.yaml for DIR/in/TOP.ref.v
# against DIR/in/NETLIST, with the folder DIR/in/HINTS as hints if given
eq_job = \
  { echo "input_paths:"; \
    echo "  - ['in/$(2).ref.v', 'in/$(2).ref.v.boxes']"; \
    echo "  - ['in/$(3)', 'in/$(2).ref.v.boxes']"; \
    echo "verilog_design1_top: '$(2)'"; \
    echo "verilog_design2_top: '$(2)'"; \
    echo "liberty_files: $(call eq_list,$(EQ_LIBS))"; \
    echo "ignored_cells: $(call eq_list,$(EQ_IGNORED))"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    $(if $(4),echo "hints: ['in/$(4)']";) \
    echo "threads: $(EQ_THREADS)"; \
    echo "budget_wall_s: $(EQ_WALL)"; \
    echo "report_json: report.json"; \
    echo "log_file: eq.log"; } > $(1)/job.yaml

# $(call eq_run,DIR) runs the job of DIR and writes DIR/result. Only exit 0 is
# a pass: 1 is a difference, 2 no answer within the budget, 3 to 5 a refused
# input or a run that could not start.
eq_run = ( \
  cd $(1) && start=$$(date +%s) && \
  { eqcheck --config job.yaml > eq.out 2>&1; code=$$?; } ; \
  seconds=$$(( $$(date +%s) - start )); \
  case $$code in \
    0) verdict=PASS ;; \
    1) verdict="FAIL not equal" ;; \
    2) verdict="FAIL undecided" ;; \
    *) verdict="FAIL error $$code" ;; \
  esac; \
  echo "$$verdict, $$seconds s" > result; \
  grep -h 'Verdict:' eq.out | tail -1 >> result; \
  test "$$code" = 0 )

