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
# Equivalence of netlists to the RTL (outside CI)
# -----------------------------------------------------------------------------
# eq-NAME synthesizes unit NAME with its stages and reference into
# build/eq/NAME/in and proves the netlist equal to the RTL.
EQ_DIR   := $(BUILD)/eq
EQ_UNITS := tdpd_sup tdpd_regs tdpd_coef

.PHONY: eq
eq: $(EQ_UNITS:%=eq-%)

eq-%: FORCE
	@$(call synth_run,$*,$(EQ_DIR)/$*/in,$(EQ_DIR)/$*/in/stages)
	@$(call eq_job,$(EQ_DIR)/$*,$*,$*.v,stages)
	@$(call eq_run,$(EQ_DIR)/$*); status=$$?; echo "eq-$*: $$(head -1 $(EQ_DIR)/$*/result)"; exit $$status

# eq-fault-NAME reruns the check of eq-NAME on a copy of its netlist with one
# AND cell turned into an OR (one at an output port where there is one), and
# passes only when the check finds the difference.
eq-fault-%: FORCE
	@test -s $(EQ_DIR)/$*/in/$*.v || { echo "eq-fault-$*: run make eq-$* first"; exit 1; }
	@rm -rf $(EQ_DIR)/$*-fault
	@mkdir -p $(EQ_DIR)/$*-fault/in
	@cp -r $(EQ_DIR)/$*/in/stages $(EQ_DIR)/$*/in/$*.ref.v $(EQ_DIR)/$*/in/$*.ref.v.boxes $(EQ_DIR)/$*-fault/in/
	@$(PYTHON) dv/gate/plant_cell_fault.py $(EQ_DIR)/$*/in/$*.v $(EQ_DIR)/$*-fault/in/$*.v
	@$(call eq_job,$(EQ_DIR)/$*-fault,$*,$*.v,stages)
	@$(call eq_run,$(EQ_DIR)/$*-fault); \
	 echo "eq-fault-$*: the check gives $$(head -1 $(EQ_DIR)/$*-fault/result)"; \
	 grep -q '^FAIL not equal' $(EQ_DIR)/$*-fault/result

# eq-routed-NAME proves the routed netlist of unit NAME equal to its RTL.
# ROUTED_RUN is the folder of the layout run (results/6_final.v, with the
# stages of its synthesis as hints, and the top's parameter overrides in
# synth/synth.rpt) and ROUTED_ROOT the tree whose rtl/ it was built from.
# Both are copied first. Sources newer than the netlist that synthesis wrote
# are listed in newer.txt. Where they belong to the unit, the proof fails and
# the layout must be run again.
ROUTED_ROOT ?= $(CURDIR)
ROUTED_RUN  ?= $(BUILD)/pnr/$*

.PHONY: eq-routed
eq-routed: $(PNR_UNITS:%=eq-routed-%)

eq-routed-%: FORCE
	@test -s $(ROUTED_RUN)/results/6_final.v || { echo "eq-routed-$*: no routed netlist in $(ROUTED_RUN)"; exit 1; }
	@rm -rf $(EQ_DIR)/routed-$*
	@mkdir -p $(EQ_DIR)/routed-$*/in $(EQ_DIR)/routed-$*/src
	@find $(ROUTED_ROOT)/rtl -newer $(ROUTED_RUN)/synth/$*.v -type f > $(EQ_DIR)/routed-$*/newer.txt; \
	 test ! -s $(EQ_DIR)/routed-$*/newer.txt || \
	   echo "eq-routed-$*: note, $$(wc -l < $(EQ_DIR)/routed-$*/newer.txt) sources are newer than the netlist (newer.txt)"
	@cp $(ROUTED_RUN)/results/6_final.v $(EQ_DIR)/routed-$*/in/$*.v
	@cp -r $(ROUTED_RUN)/synth/stages $(EQ_DIR)/routed-$*/in/stages
	@cp -r $(ROUTED_ROOT)/rtl $(EQ_DIR)/routed-$*/src/
	@parameters=$$(sed -n 's/^parameters //p' $(ROUTED_RUN)/synth/synth.rpt | tr -d ','); \
	 test -z "$$parameters" || echo "eq-routed-$*: parameters $$parameters"; \
	 $(call eq_reference,$*,$(EQ_DIR)/routed-$*/src,$(EQ_DIR)/routed-$*/in,$$parameters)
	@$(call eq_job,$(EQ_DIR)/routed-$*,$*,$*.v,stages)
	@sha256sum $(EQ_DIR)/routed-$*/in/$*.v > $(EQ_DIR)/routed-$*/netlist.sha256
	@$(call eq_run,$(EQ_DIR)/routed-$*); status=$$?; \
	 echo "eq-routed-$*: $$(head -1 $(EQ_DIR)/routed-$*/result)"; exit $$status

# -----------------------------------------------------------------------------
# Gate-level simulation of the synthesized block (outside CI)
# -----------------------------------------------------------------------------
# The netlist has no checkers and no line of the RTL, so the testbench reads
# only the package of constants beside it.
GATE_DIR          := $(BUILD)/gate
GATE_NETLIST      ?= $(BUILD)/synth/$(TOP)/$(TOP).v
GATE_CASE         ?= swap_short
GATE_RESET_CYCLES ?= 16
GATE_FILES         = dv/gate/pkg.f syn/macros/macros.f $(GATE_DIR)/netlist.f

.PHONY: gate gate-reset
$(GATE_DIR)/netlist.f: FORCE
	@mkdir -p $(@D)
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@printf '%s\n' $(abspath $(GATE_NETLIST)) $(CELL_MODELS) > $@

gate: $(GATE_DIR)/netlist.f
	@rm -rf $(GATE_DIR)/$(GATE_CASE)
	@mkdir -p $(GATE_DIR)/$(GATE_CASE)
	@$(PYTHON) dv/model/make_case.py $(GATE_CASE) $(GATE_DIR)/$(GATE_CASE) > $(GATE_DIR)/$(GATE_CASE)/prep.log 2>&1 \
	  || { echo "gate: $(GATE_CASE) FAIL prep"; exit 1; }
	@$(call gate_sim_run,$(GATE_FILES) $(TB_F),tdpd_tb,+case=$(abspath $(GATE_DIR)/$(GATE_CASE)),$(GATE_DIR)/$(GATE_CASE)/sim.log) \
	  && grep -q "CASE .* PASS" $(GATE_DIR)/$(GATE_CASE)/sim.log \
	  || { tail -20 $(GATE_DIR)/$(GATE_CASE)/sim.log; echo "gate: $(GATE_CASE) FAIL sim"; exit 1; }
	@$(PYTHON) dv/model/check_case.py $(GATE_CASE) $(GATE_DIR)/$(GATE_CASE) > $(GATE_DIR)/$(GATE_CASE)/check.log 2>&1 \
	  || { cat $(GATE_DIR)/$(GATE_CASE)/check.log; echo "gate: $(GATE_CASE) FAIL check"; exit 1; }
	@grep -h '^case ' $(GATE_DIR)/$(GATE_CASE)/sim.log
	@echo "gate: $(GATE_CASE) PASS"

gate-reset: $(GATE_DIR)/netlist.f
	@mkdir -p $(GATE_DIR)/reset
	@$(call gate_sim_run,$(GATE_FILES) dv/gate/reset_tb.f,tdpd_gate_reset_tb,+reset_cycles=$(GATE_RESET_CYCLES),$(GATE_DIR)/reset/sim.log) \
	  && grep -q "GATE RESET PASS" $(GATE_DIR)/reset/sim.log \
	  || { tail -20 $(GATE_DIR)/reset/sim.log; echo "gate-reset: FAIL"; exit 1; }
	@grep -h 'control outputs' $(GATE_DIR)/reset/sim.log
	@echo "gate-reset: PASS"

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
