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

# JOB_TIMES=FILE appends the wall and CPU seconds of every recipe line to FILE
# (dv/job_times.py sums them).
ifneq ($(JOB_TIMES),)
SHELL       := $(CURDIR)/dv/timed_shell.sh
.SHELLFLAGS  = target=$@ log=$(abspath $(JOB_TIMES)) -c
endif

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
               tdpd_sup tdpd_stat tdpd_regs tdpd_env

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
# netlist under build/pnr/NAME by the stock flow ("Synthesis", section
# "Flow").
include tools/pnr.mk

PNR_UNITS := tdpd_sup tdpd_regs tdpd_cap tdpd_coef tdpd_stat tdpd_env tdpd_pachar tdpd_align \
             tdpd_cfr
PNR_DIRS   = $(PNR_UNITS:%=$(BUILD)/pnr/%)

.PHONY: pnr
pnr: $(PNR_UNITS:%=pnr-%)
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_DIRS) > $(BUILD)/pnr/summary.rpt; \
	  status=$$?; cat $(BUILD)/pnr/summary.rpt; exit $$status

# The actuator and the learning engine are laid out by hierarchy. Each of
# their sub-blocks is laid out alone and leaves an abstract (LEF and a timing
# model at each corner), and the unit's run places those as hard blocks and
# lays out the logic of its own body around them ("Synthesis", section
# "Actuator and learning engine"). pnr-tdpd_act and pnr-tdpd_learn run their sub-blocks
# first. PNR_KEEP_BLOCKS=1 takes the sub-blocks from their last runs instead.
# tdpd_pow runs at the actuator's parameters.
PNR_ACT_BLOCKS   := tdpd_act_lane tdpd_pow tdpd_act_coef tdpd_act_gain tdpd_act_win
PNR_LEARN_BLOCKS := tdpd_learn_array tdpd_learn_grad tdpd_learn_input tdpd_learn_output \
                    tdpd_learn_win
PNR_BLOCKS       := $(PNR_ACT_BLOCKS) $(PNR_LEARN_BLOCKS)
PNR_HIER         := tdpd_act tdpd_learn

pnr-tdpd_pow: PNR_PARAMETERS = Width=22 RegisterOutput=0
pnr-tdpd_act_lane pnr-tdpd_learn_array: PNR_SDC = syn/pnr/tdpd_block.sdc
pnr-tdpd_act pnr-tdpd_learn: private PNR_SDC = syn/pnr/tdpd_block.sdc
$(PNR_BLOCKS:%=pnr-%): PNR_TARGETS = finish generate_abstract

# private, so that the sub-blocks run first do not take the unit's settings
pnr-tdpd_act: private PNR_HARD = $(PNR_ACT_BLOCKS)
pnr-tdpd_act: $(if $(PNR_KEEP_BLOCKS),,$(PNR_ACT_BLOCKS:%=pnr-%))
pnr-tdpd_learn: private PNR_HARD = $(PNR_LEARN_BLOCKS)
pnr-tdpd_learn: $(if $(PNR_KEEP_BLOCKS),,$(PNR_LEARN_BLOCKS:%=pnr-%))

# pnr-body-NAME lays out the body logic of unit NAME alone, in
# build/pnr/NAME_body, with every wire to a hard block as a port of the run.
pnr-body-tdpd_act: PNR_HARD = $(PNR_ACT_BLOCKS)
pnr-body-tdpd_learn: PNR_HARD = $(PNR_LEARN_BLOCKS)
pnr-body-%: PNR_SDC = syn/pnr/tdpd_block.sdc
pnr-body-%: PNR_BODY = 1

pnr-body-%: FORCE
	@$(foreach b,$(PNR_HARD),$(call pnr_hard_check,$(b));)
	@$(call pnr_synth,$*,$(BUILD)/pnr/$*_body)
	@$(call pnr_flow,$*,$(BUILD)/pnr/$*_body)
	@$(PYTHON) syn/pnr/pnr_report.py $(BUILD)/pnr/$*_body

# pnr-flat-NAME lays out unit NAME whole, with no hard block, in
# build/pnr/NAME_flat, with the unit constraints of every unit taken whole.
pnr-flat-%: PNR_HARD =

pnr-flat-%: FORCE
	@$(call pnr_synth,$*,$(BUILD)/pnr/$*_flat)
	@$(call pnr_flow,$*,$(BUILD)/pnr/$*_flat)
	@$(PYTHON) syn/pnr/pnr_report.py $(BUILD)/pnr/$*_flat

.PHONY: pnr-blocks pnr-hier
pnr-blocks: $(PNR_BLOCKS:%=pnr-%)
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_BLOCKS:%=$(BUILD)/pnr/%) > $(BUILD)/pnr/blocks.rpt; \
	  status=$$?; cat $(BUILD)/pnr/blocks.rpt; exit $$status

pnr-hier: $(PNR_HIER:%=pnr-%)
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_HIER:%=$(BUILD)/pnr/%) > $(BUILD)/pnr/hier.rpt; \
	  status=$$?; cat $(BUILD)/pnr/hier.rpt; exit $$status

pnr-%: FORCE
	@$(foreach b,$(PNR_HARD),$(call pnr_hard_check,$(b));)
	@$(call pnr_synth,$*,$(BUILD)/pnr/$*)
	@$(call pnr_flow,$*,$(BUILD)/pnr/$*)
	@$(PYTHON) syn/pnr/pnr_report.py $(BUILD)/pnr/$*

# -----------------------------------------------------------------------------
# Equivalence of netlists to the RTL (outside CI)
# -----------------------------------------------------------------------------
# eq-NAME synthesizes unit NAME with its stages and reference into
# build/eq/NAME/in and proves the netlist equal to the RTL.
EQ_DIR   := $(BUILD)/eq
EQ_UNITS := tdpd_sup tdpd_regs tdpd_coef tdpd_env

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
# the layout must be run again. A unit laid out by hierarchy is proved with
# its hard blocks as boxes, compared at their pins, and each block has a
# proof of its own (eq-routed-BLOCK).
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
	 hard=$$(sed -n 's/^hard blocks //p' $(ROUTED_RUN)/synth/synth.rpt | tr -d ','); \
	 test -z "$$parameters" || echo "eq-routed-$*: parameters $$parameters"; \
	 test -z "$$hard" || echo "eq-routed-$*: hard blocks compared at their pins: $$hard"; \
	 $(call eq_reference,$*,$(EQ_DIR)/routed-$*/src,$(EQ_DIR)/routed-$*/in,$$parameters,$$hard)
	@$(call eq_job,$(EQ_DIR)/routed-$*,$*,$*.v,stages)
	@sha256sum $(EQ_DIR)/routed-$*/in/$*.v > $(EQ_DIR)/routed-$*/netlist.sha256
	@$(call eq_run,$(EQ_DIR)/routed-$*); status=$$?; \
	 echo "eq-routed-$*: $$(head -1 $(EQ_DIR)/routed-$*/result)"; exit $$status

# eq-body-NAME proves the body run of unit NAME (pnr-body-NAME) equal to the
# unit's RTL. The routed body is joined again to the hard block instances of
# its synthesis (syn/pnr/body_stitch.py), and the blocks are boxes in both
# designs, compared at their pins. BODY_RUN is the folder of the body run.
# The stages of synthesis name the blocks but do not define them, so the
# copies given as hints get the box declarations, without which the checker
# leaves them out.
BODY_RUN ?= $(BUILD)/pnr/$*_body

eq-body-%: FORCE
	@test -s $(BODY_RUN)/results/6_final.v || { echo "eq-body-$*: no routed netlist in $(BODY_RUN)"; exit 1; }
	@rm -rf $(EQ_DIR)/body-$*
	@mkdir -p $(EQ_DIR)/body-$*/in $(EQ_DIR)/body-$*/src
	@find $(ROUTED_ROOT)/rtl -newer $(BODY_RUN)/synth/$*.v -type f > $(EQ_DIR)/body-$*/newer.txt; \
	 test ! -s $(EQ_DIR)/body-$*/newer.txt || \
	   echo "eq-body-$*: note, $$(wc -l < $(EQ_DIR)/body-$*/newer.txt) sources are newer than the netlist (newer.txt)"
	@hard=$$(sed -n 's/^hard blocks //p' $(BODY_RUN)/synth/synth.rpt | tr -d ','); \
	 test -n "$$hard" || { echo "eq-body-$*: no hard blocks in $(BODY_RUN)/synth/synth.rpt"; exit 1; }; \
	 echo "eq-body-$*: hard blocks compared at their pins: $$hard"; \
	 cp -r $(BODY_RUN)/synth/stages $(EQ_DIR)/body-$*/in/stages && \
	 cp -r $(ROUTED_ROOT)/rtl $(EQ_DIR)/body-$*/src/ && \
	 $(call eq_reference,$*,$(EQ_DIR)/body-$*/src,$(EQ_DIR)/body-$*/in,,$$hard) && \
	 $(PYTHON) syn/pnr/body_stitch.py $(BODY_RUN)/synth/$*.v $(BODY_RUN)/results/6_final.v \
	   $(EQ_DIR)/body-$*/in/$*.ref.v.boxes $(EQ_DIR)/body-$*/in/$*.v --hard $$hard && \
	 for stage in $(EQ_DIR)/body-$*/in/stages/*.v; do cat $(EQ_DIR)/body-$*/in/$*.ref.v.boxes >> $$stage; done
	@$(call eq_job,$(EQ_DIR)/body-$*,$*,$*.v,stages)
	@sha256sum $(BODY_RUN)/results/6_final.v > $(EQ_DIR)/body-$*/netlist.sha256
	@$(call eq_run,$(EQ_DIR)/body-$*); status=$$?; \
	 echo "eq-body-$*: $$(head -1 $(EQ_DIR)/body-$*/result)"; exit $$status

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
	  && grep -Eq '$(CASE_PASS)' $(GATE_DIR)/$(GATE_CASE)/sim.log \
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
LONG_CASES := loop_learn_wh loop_learn_cfr loop_learn_et loop_learn_subnyq loop_pa_step learn_arctan \
              loop_diverge learn_mode_changes obs_apply_drain obs_apply_learn learn_zero_tone_r4 \
              learn_zero_tone obs_dead_link learn_obs_faults obs_low_power loop_char_wh

TEST_RESULTS := $(CHECK_TESTS:%=$(TEST_DIR)/%/result) \
                $(LONG_CASES:%=$(TEST_DIR)/%/result) $(UNIT_TESTS:%=$(TEST_DIR)/%/result) \
                $(TEST_DIR)/learn_float/result $(TOP_CASES:%=$(TEST_DIR)/%/result) \
                $(STATIC_CASES:%=$(TEST_DIR)/static_%/result) \
                $(RANDOM_START_CASES:%=$(TEST_DIR)/random_start_%/result)

.PHONY: long
long: $(LONG_CASES:%=$(TEST_DIR)/%/result)

# The summary is given every test by name, so that one without a result fails.
test_names = $(sort $(patsubst $(TEST_DIR)/%/result,%,$(1)))

test: selfcheck long unit top
	@$(PYTHON) dv/summary.py $(TEST_DIR) $(call test_names,$(TEST_RESULTS))

# -----------------------------------------------------------------------------
# Line and branch coverage (the runs prepare their own inputs)
# -----------------------------------------------------------------------------
include dv/coverage.mk

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOLS_CHECK)

# -----------------------------------------------------------------------------
# Planted faults (deliberate test bugs, applied to copies under build/mutants)
# -----------------------------------------------------------------------------
# One target per row, the rows with an equivalence proof first because they
# run longest.
MUTANT_TABLE  := dv/mutants/mutants.tsv
MUTANT_PROOFS := $(shell awk -F'\t' '$$1 ~ /^M[0-9]/ && $$8 ~ /^equivalent/ {print $$1}' $(MUTANT_TABLE))
MUTANT_IDS    := $(MUTANT_PROOFS) \
                 $(filter-out $(MUTANT_PROOFS),$(shell awk -F'\t' '$$1 ~ /^M[0-9]/ {print $$1}' $(MUTANT_TABLE)))
MUTANT_TESTS  := $(sort $(shell awk -F'\t' '$$1 ~ /^M[0-9]/ {print $$7}' $(MUTANT_TABLE)))
MUTANT_DIR    := $(BUILD)/mutants

# A row counts only where its test passes on the unmutated tree. The report
# reads that test's own result, which runs beside the rows.
mutant_report = $(PYTHON) dv/mutants/mutate.py report $(MUTANT_DIR) --baseline $(TEST_DIR)

.PHONY: mutants
mutants: $(MUTANT_IDS:%=$(MUTANT_DIR)/%.verdict) $(MUTANT_TESTS:%=$(TEST_DIR)/%/result)
	@$(mutant_report)

# A row's run takes the inputs that its test prepared on the unmutated tree,
# because no generator reads the RTL.
MUTANT_ROWS := $(shell awk -F'\t' '$$1 ~ /^M[0-9]/ {print $$1 "=" $$7}' $(MUTANT_TABLE))
$(foreach r,$(MUTANT_ROWS),$(eval \
  $(MUTANT_DIR)/$(firstword $(subst =, ,$(r))).verdict: $(TEST_DIR)/$(lastword $(subst =, ,$(r)))/prepared))

$(MUTANT_DIR)/%.verdict: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(PYTHON) dv/mutants/mutate.py one $* $@ --prepared $(TEST_DIR) \
	   --build-error '$(SIM_BUILD_ERROR)' --run-failure '$(SIM_RUN_FAILURE)'

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
FORMAL_RUNS := tdpd_coef_exclusivity.prove tdpd_coef_swap.prove tdpd_coef_swap.cover \
               tdpd_sup_recovery.prove tdpd_sup_recovery.bmc tdpd_sup_recovery.cover
FORMAL_DIR  := $(BUILD)/formal

# Each run leaves PASS or FAIL in its result file, which formal_verdict reads.
formal_verdict = failed=0; \
  for r in $(FORMAL_RUNS); do \
    grep -q '^PASS' $(FORMAL_DIR)/$$r.result 2>/dev/null || { echo "formal: FAILED $$r"; failed=1; }; \
  done; \
  if [ $$failed = 0 ]; then echo "formal: every proof passed"; else false; fi

.PHONY: formal
formal: $(FORMAL_RUNS:%=$(FORMAL_DIR)/%.result)
	@$(formal_verdict)

$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if sby -f -d $(FORMAL_DIR)/$(subst .,_,$*) formal/$(basename $*).sby $(subst .,,$(suffix $*)) \
	      > $(FORMAL_DIR)/$(subst .,_,$*).log 2>&1; then \
	   echo PASS > $@; \
	 else \
	   echo FAIL > $@; tail -20 $(FORMAL_DIR)/$(subst .,_,$*).log; \
	 fi
	@echo "formal $*: $$(cat $@)"

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------
# .ci/run makes the goals of CI_GOALS in one make -k -j run. Each goal reads
# its own summary, so the tests are those of make test. The goal ci-first
# holds the heads of the longest chains, which make starts first.
#
# In one pass over its goals make starts every target that is ready, waiting
# for a job slot at each, and takes up a target whose prerequisites were
# still running only in the next pass. The short runs therefore wait for the
# top-level coverage build, so that the long coverage runs start as soon as
# it is done rather than after every short run has started.
CI_GOALS    := ci-first test coverage formal mutants lint elab
CI_TESTS    := $(TEST_RESULTS)
CI_COV_RUNS := $(COV_RUNS)
CI_BINARIES := $(COV_TOPS)
CI_GATE     := $(COV_DIR)/bin/tdpd_tb/done

CI_FIRST := $(CHECK_TESTS:%=$(TEST_DIR)/%/result) $(CI_GATE) \
            $(LONG_CASES:%=$(TEST_DIR)/%/result) $(COV_LONG:%=$(COV_DIR)/run/%/result) \
            $(MUTANT_PROOFS:%=$(MUTANT_DIR)/%.verdict) $(FORMAL_RUNS:%=$(FORMAL_DIR)/%.result) \
            $(CI_BINARIES:%=$(COV_DIR)/bin/%/done)
CI_LATER := $(filter-out $(CI_FIRST),$(CI_TESTS) $(CI_COV_RUNS:%=$(COV_DIR)/run/%/result) \
                                     $(MUTANT_IDS:%=$(MUTANT_DIR)/%.verdict))

# The long cases prepare their inputs in targets of their own, so in the
# first pass make only starts those preparations. Every other run and
# preparation waits for them, so that the long cases start next, ahead of the
# short runs.
CI_PREP       := $(LONG_CASES:%=$(TEST_DIR)/%/prepared)
CI_PREP_LATER := $(filter-out $(CI_PREP),$(patsubst %/result,%/prepared, \
                   $(filter $(TOP_CASES:%=$(TEST_DIR)/%/result) $(UNIT_TESTS:%=$(TEST_DIR)/%/result),$(CI_TESTS))))

# The planted faults with a proof, the proofs and the unit coverage builds
# wait for the top-level coverage build too. Started earlier, they took the
# job slots that its compiler runs handed back, and the coverage runs of the
# long cases then waited behind them.
CI_AFTER_GATE := $(filter-out $(CHECK_TESTS:%=$(TEST_DIR)/%/result) $(CI_GATE) \
                   $(LONG_CASES:%=$(TEST_DIR)/%/result) $(COV_LONG:%=$(COV_DIR)/run/%/result),$(CI_FIRST))

ifneq ($(filter ci ci-first,$(MAKECMDGOALS)),)
$(CI_LATER) $(CI_AFTER_GATE): | $(CI_GATE)
$(filter-out $(CHECK_TESTS:%=$(TEST_DIR)/%/result) $(CI_GATE) $(LONG_CASES:%=$(TEST_DIR)/%/result),$(CI_FIRST)) \
  $(CI_LATER) $(CI_PREP_LATER): | $(CI_PREP)
endif

.PHONY: ci ci-first
ci-first: case-list $(CI_FIRST)

ci: $(CI_GOALS)
	@echo "ci: every summary passed"
