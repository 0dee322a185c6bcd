# =============================================================================
# Makefile : lint, test and elaboration of Tamarisk-DPD
# =============================================================================

BUILD   ?= build
PYTHON  ?= python3
RTL_F   := rtl/tdpd.f
SVA_F   := rtl/sva/tdpd_sva.f
TB_F    := dv/tb/tdpd_tb.f
TOP     := tdpd_top

include tools/tools.mk

.PHONY: all lint test elab unit top clean
all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# the two shipped builds: behavioural RAMs, and ASAP7 macros with their models
LINT_BUILDS := plain macros
LINT_plain  :=
LINT_macros := -DTDPD_ASAP7_MACROS -f syn/macros/macros.f

lint:
	@mkdir -p $(BUILD)/lint
	@$(foreach b,$(LINT_BUILDS), \
	  echo "lint: verilator, $(b) build"; \
	  verilator --lint-only -Wall $(LINT_$(b)) --top-module $(TOP) -f $(RTL_F) -f $(SVA_F) \
	    rtl/lint_waivers.vlt || exit 1; \
	  echo "lint: slang, $(b) build"; \
	  slang -q $(LINT_$(b)) --top $(TOP) -f $(RTL_F) -f $(SVA_F) || exit 1;)
	@echo "lint: documents"
	@for d in doc/*.rst; do \
	  $(PYTHON) -m docutils --halt=warning $$d $(BUILD)/lint/$$(basename $$d .rst).html || exit 1; \
	done

# -----------------------------------------------------------------------------
# Elaboration by the synthesis reader
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@$(call elab_run,$(RTL_F),$(TOP),$(BUILD)/elab/elab.log) \
	  || { tail -30 $(BUILD)/elab/elab.log; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"

# -----------------------------------------------------------------------------
# Synthesis and timing at the slow corner (ASAP7 macros for the large RAMs)
# -----------------------------------------------------------------------------
# The whole block gives the timing across units. Each unit is also run alone,
# because only a run of its own gives its area.
SYNTH_UNITS := tdpd_cfr tdpd_act tdpd_coef tdpd_cap tdpd_align tdpd_pachar tdpd_learn \
               tdpd_sup tdpd_stat tdpd_regs

.PHONY: synth
synth: synth-$(TOP) $(SYNTH_UNITS:%=synth-%)
	@{ $(synth_header); \
	   $(foreach r,$(TOP) $(SYNTH_UNITS),$(call synth_line,$(r),$(BUILD)/synth/$(r));) \
	 } > $(BUILD)/synth/summary.rpt
	@cat $(BUILD)/synth/summary.rpt
	@$(foreach r,$(TOP) $(SYNTH_UNITS),$(call synth_verdict,$(BUILD)/synth/$(r));)
	@echo "synth: every run meets the clock by the estimate of the layout"

synth-%: FORCE
	@$(call synth_run,$*,$(BUILD)/synth/$*)

# -----------------------------------------------------------------------------
# Layout at the slow and fast corners (outside CI)
# -----------------------------------------------------------------------------
# Each unit is synthesized with setup margin for layout and taken to a routed
# netlist under build/pnr/NAME by the stock flow (syn/README.rst).
include tools/pnr.mk

PNR_UNITS := tdpd_sup tdpd_regs tdpd_cap tdpd_coef tdpd_stat tdpd_pachar tdpd_align tdpd_cfr
PNR_DIRS   = $(PNR_UNITS:%=$(BUILD)/pnr/%)

.PHONY: pnr
pnr: $(PNR_UNITS:%=pnr-%)
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_DIRS) > $(BUILD)/pnr/summary.rpt; \
	  status=$$?; cat $(BUILD)/pnr/summary.rpt; exit $$status

# The actuator and the learning engine are too large for one run each, so
# they are laid out by sub-block (syn/README.rst, "Actuator and learning
# engine"). tdpd_pow runs at the actuator's parameters.
PNR_BLOCKS := tdpd_act_lane tdpd_act_coef tdpd_act_gain tdpd_act_win tdpd_pow \
              tdpd_learn_array tdpd_learn_grad tdpd_learn_input tdpd_learn_output tdpd_learn_win

pnr-tdpd_pow: PNR_PARAMETERS = Width=22 RegisterOutput=0
pnr-tdpd_act_lane pnr-tdpd_learn_array: PNR_SDC = syn/pnr/tdpd_block.sdc

.PHONY: pnr-blocks
pnr-blocks: $(PNR_BLOCKS:%=pnr-%)
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_BLOCKS:%=$(BUILD)/pnr/%) > $(BUILD)/pnr/blocks.rpt; \
	  status=$$?; cat $(BUILD)/pnr/blocks.rpt; exit $$status

pnr-%: FORCE
	@$(call pnr_synth,$*,$(BUILD)/pnr/$*)
	@$(call pnr_flow,$*,$(BUILD)/pnr/$*)
	@$(PYTHON) syn/pnr/pnr_report.py $(BUILD)/pnr/$*

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
include dv/tests.mk

# The longest cases come first, so that under make -j they start ahead of the
# short ones and do not set the end of the run.
LONG_CASES := loop_learn_cfr loop_learn_wh loop_pa_step loop_diverge learn_mode_changes \
              learn_arctan learn_zero_tone learn_obs_faults loop_char_wh

.PHONY: long
long: $(LONG_CASES:%=$(TEST_DIR)/%/result)

test: long unit top
	@$(PYTHON) dv/summary.py $(BUILD)/test

# -----------------------------------------------------------------------------
# Line and branch coverage (after make test, whose case folders it reuses)
# -----------------------------------------------------------------------------
include dv/coverage.mk

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOLS_CHECK)

# -----------------------------------------------------------------------------
# Planted faults (deliberate test bugs, applied to copies under build/mutants)
# -----------------------------------------------------------------------------
.PHONY: mutants
MUTANT_JOBS ?= 4

mutants:
	@$(PYTHON) dv/mutants/mutate.py run --jobs $(MUTANT_JOBS)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
FORMAL_RUNS := tdpd_coef_exclusivity.prove tdpd_coef_swap.prove tdpd_coef_swap.cover \
               tdpd_sup_recovery.prove tdpd_sup_recovery.bmc tdpd_sup_recovery.cover

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@$(foreach r,$(FORMAL_RUNS), \
	  echo "formal: $(r)"; \
	  sby -f -d $(BUILD)/formal/$(subst .,_,$(r)) formal/$(basename $(r)).sby \
	    $(subst .,,$(suffix $(r))) > $(BUILD)/formal/$(subst .,_,$(r)).log 2>&1 \
	    || { tail -20 $(BUILD)/formal/$(subst .,_,$(r)).log; exit 1; };)
	@echo "formal: every proof passed"
