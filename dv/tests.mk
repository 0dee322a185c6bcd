# =============================================================================
# tests.mk : unit tests and top-level cases
# =============================================================================

TEST_DIR := $(BUILD)/test

# -----------------------------------------------------------------------------
# Prepared inputs
# -----------------------------------------------------------------------------
# The generator of a unit test or top-level case runs once, in a target of its
# own, whose inputs the test, its coverage run and the planted faults of the
# test share. The file prepared holds PASS and the names of what the
# generator wrote, or FAIL.
case_prep = $(if $(filter unit_%,$(1)),$(or $($(1)_PREP),true),$(PYTHON) dv/model/make_case.py $(1) $(TEST_DIR)/$(1))

.PRECIOUS: $(TEST_DIR)/%/prepared

$(TEST_DIR)/%/prepared: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@if { $(call case_prep,$*); } > $(@D)/prep.log 2>&1; then \
	   printf '%s\n' PASS $$(cd $(@D) && ls -A | grep -vx prep.log) > $@; \
	 else \
	   echo FAIL > $@; \
	 fi

# $(call check_failure,LOG) writes the result line of a failed check command.
# A command names its failed checks on the last line of its log, CHECK LABEL
# FAIL NAME..., and the known-issues list can waive those checks by name. Any
# other last line, that of a crash included, gives plain FAIL check.
check_failure = echo FAIL check $$(tail -n 1 $(1) 2>/dev/null | awk '$$1 == "CHECK" && $$3 == "FAIL" { \
                  for (i = 4; i <= NF; i++) if ($$i !~ /^[a-z][a-z0-9_]*$$/) exit; \
                  for (i = 4; i <= NF; i++) printf " %s", $$i }')

# $(call prepared,FOLDER) is true where the inputs of FOLDER were prepared
prepared = test "$$(head -1 $(1)/prepared 2>/dev/null)" = PASS

# $(call link_prepared,FOLDER,TO) gives TO the prepared inputs of FOLDER as
# hard links, and copies them where FOLDER and TO lie on different file
# systems. A run must therefore never write into a prepared file, because the
# write would reach the test's own input.
link_prepared = { $(call prepared,$(1)) && \
  (cd $(1) && tail -n +2 prepared | xargs -r cp -r -l -t $(abspath $(2)) 2>/dev/null \
   || tail -n +2 prepared | xargs -r cp -r -t $(abspath $(2))); }

# -----------------------------------------------------------------------------
# Model self-checks and generated files
# -----------------------------------------------------------------------------
# Each passes when its command exits with 0. make test and the goal ci start
# these ahead of the design's tests, which do not wait for them.
CHECK_TESTS := model_selftest twin_check regs_header table_pow table_rsqrt table_stat table_sup_log \
               table_env model_subnyquist_delay summary_waivers

model_selftest_CHECK         := $(PYTHON) dv/model/selftest.py
model_subnyquist_delay_CHECK := $(PYTHON) dv/model/selftest_subnyquist.py --delay
twin_check_CHECK             := $(PYTHON) dv/model/run_twin.py --check
regs_header_CHECK            := $(PYTHON) sw/gen_regs.py --check
summary_waivers_CHECK        := $(PYTHON) dv/summary_waivers.py

# $(call table_check,NAME,GENERATOR,OUTPUT OPTION,COMMITTED FILE) writes the
# table again into the test folder and compares it byte for byte
define table_check
table_$(1)_CHECK := $$(PYTHON) $(2) $(3) $$(TEST_DIR)/table_$(1)/$(notdir $(4)) \
                    && cmp $$(TEST_DIR)/table_$(1)/$(notdir $(4)) $(4)
endef
$(eval $(call table_check,pow,rtl/common/gen_pow_table.py,--output,rtl/common/tdpd_pow_table.sv))
$(eval $(call table_check,rsqrt,rtl/common/gen_rsqrt_table.py,--out,rtl/common/tdpd_rsqrt_table.sv))
$(eval $(call table_check,stat,rtl/stat/gen_stat_tables.py,--out,rtl/stat/tdpd_stat_tables.sv))
$(eval $(call table_check,sup_log,rtl/sup/gen_sup_log_table.py,--out,rtl/sup/tdpd_sup_log_table.sv))
$(eval $(call table_check,env,rtl/env/gen_env_tables.py,--out,rtl/env/tdpd_env_tables.sv))

.PHONY: selfcheck
selfcheck: $(CHECK_TESTS:%=$(TEST_DIR)/%/result)

$(CHECK_TESTS:%=$(TEST_DIR)/%/result): $(TEST_DIR)/%/result: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@if test -n '$(strip $($*_CHECK))' && { $($*_CHECK); } > $(@D)/check.log 2>&1; then \
	   echo PASS > $@; else $(call check_failure,$(@D)/check.log) > $@; fi
	@echo "$*: $$(cat $@)"

# -----------------------------------------------------------------------------
# Unit testbenches
# -----------------------------------------------------------------------------
UNIT_TESTS := unit_align unit_align_refine unit_align_balance unit_coef unit_regs unit_cfr unit_cfr_random unit_halfband

unit_align_FILES := dv/unit/align/files.f
unit_align_TOP   := tdpd_align_tb
unit_align_PREP  := $(PYTHON) dv/unit/align/gen_cases.py --out $(TEST_DIR)/unit_align/cases --long
unit_align_ARGS  := +CASES=$(TEST_DIR)/unit_align/cases

# wideband delays held to 1/64 sample, 16K captures at a 4K window
unit_align_refine_FILES := dv/unit/align/files.f
unit_align_refine_TOP   := tdpd_align_tb
unit_align_refine_PREP  := $(PYTHON) dv/unit/align/gen_cases.py --out $(TEST_DIR)/unit_align_refine/cases --refine
unit_align_refine_ARGS  := +CASES=$(TEST_DIR)/unit_align_refine/cases

# one unit through sequences of correlations with the delay hold at shifts 0, 4 and 15
unit_align_hold_FILES := dv/unit/align/files.f
unit_align_hold_TOP   := tdpd_align_tb
unit_align_hold_PREP  := $(PYTHON) dv/unit/align/gen_cases.py --out $(TEST_DIR)/unit_align_hold/cases --hold
unit_align_hold_ARGS  := +CASES=$(TEST_DIR)/unit_align_hold/cases
UNIT_TESTS += unit_align_hold

# correlations and streams at R = 2, 4 and 8
unit_align_decim_FILES := dv/unit/align/files.f
unit_align_decim_TOP   := tdpd_align_tb
unit_align_decim_PREP  := $(PYTHON) dv/unit/align/gen_cases.py --out $(TEST_DIR)/unit_align_decim/cases --decimated
unit_align_decim_ARGS  := +CASES=$(TEST_DIR)/unit_align_decim/cases
UNIT_TESTS += unit_align_decim

# random neighbour sets through the refinement alone, step limit and saturation included
unit_align_balance_FILES := dv/unit/align/refine_files.f
unit_align_balance_TOP   := tdpd_align_refine_tb
unit_align_balance_PREP  := $(PYTHON) dv/unit/align/gen_refine_vectors.py --out $(TEST_DIR)/unit_align_balance/vectors.txt
unit_align_balance_ARGS  := +VECTORS=$(TEST_DIR)/unit_align_balance/vectors.txt

unit_coef_FILES  := dv/unit/coef/tdpd_coef_tb.f
unit_coef_TOP    := tdpd_coef_tb

unit_regs_FILES  := dv/unit/regs/tdpd_regs_tb.f
unit_regs_TOP    := tdpd_regs_tb

unit_cfr_FILES   := dv/unit/cfr/tdpd_cfr_tb.f
unit_cfr_TOP     := tdpd_cfr_tb
unit_cfr_PREP    := $(PYTHON) dv/unit/cfr/make_cfr_case.py $(TEST_DIR)/unit_cfr/case --seed 1
unit_cfr_ARGS    := +stim=$(TEST_DIR)/unit_cfr/case/stim.txt +exp=$(TEST_DIR)/unit_cfr/case/exp.txt

# same stimulus style from a random start state of the unit
unit_cfr_random_FILES  := dv/unit/cfr/tdpd_cfr_tb.f
unit_cfr_random_TOP    := tdpd_cfr_tb
unit_cfr_random_PREP   := $(PYTHON) dv/unit/cfr/make_cfr_case.py $(TEST_DIR)/unit_cfr_random/case --seed 2 --cycles 12000
unit_cfr_random_ARGS   := +stim=$(TEST_DIR)/unit_cfr_random/case/stim.txt +exp=$(TEST_DIR)/unit_cfr_random/case/exp.txt
unit_cfr_random_RANDOM := tdpd_cfr

# directed peak-cancellation scenarios, one per test
CFR_SCENARIOS := close overload threshold tone drain reset blank

define cfr_scenario
unit_cfr_$(1)_FILES := dv/unit/cfr/tdpd_cfr_tb.f
unit_cfr_$(1)_TOP   := tdpd_cfr_tb
unit_cfr_$(1)_PREP  := $$(PYTHON) dv/unit/cfr/make_cfr_case.py $$(TEST_DIR)/unit_cfr_$(1)/case --scenario $(1)
unit_cfr_$(1)_ARGS  := +stim=$$(TEST_DIR)/unit_cfr_$(1)/case/stim.txt +exp=$$(TEST_DIR)/unit_cfr_$(1)/case/exp.txt
endef

$(foreach c,$(CFR_SCENARIOS),$(eval $(call cfr_scenario,$(c))))
UNIT_TESTS += $(foreach c,$(CFR_SCENARIOS),unit_cfr_$(c))

# the reset scenario also starts from a random state of the unit
unit_cfr_reset_RANDOM := tdpd_cfr

# pulse tables on the ASAP7 register-file models
unit_cfr_macros_FILES := dv/unit/cfr/tdpd_cfr_tb.f syn/macros/macros.f
unit_cfr_macros_TOP   := tdpd_cfr_tb
unit_cfr_macros_PREP  := $(PYTHON) dv/unit/cfr/make_cfr_case.py $(TEST_DIR)/unit_cfr_macros/case --seed 3 --cycles 6000
unit_cfr_macros_ARGS  := +define+TDPD_ASAP7_MACROS +stim=$(TEST_DIR)/unit_cfr_macros/case/stim.txt +exp=$(TEST_DIR)/unit_cfr_macros/case/exp.txt
UNIT_TESTS += unit_cfr_macros

# stage outputs of every beat through resets with pulses playing
unit_cfr_stage_reset_FILES := dv/unit/cfr/tdpd_cfr_stage_tb.f
unit_cfr_stage_reset_TOP   := tdpd_cfr_stage_tb
unit_cfr_stage_reset_PREP  := $(PYTHON) dv/unit/cfr/make_stage_case.py $(TEST_DIR)/unit_cfr_stage_reset/case --seed 1
unit_cfr_stage_reset_ARGS  := +stim=$(TEST_DIR)/unit_cfr_stage_reset/case/stim.txt +exp=$(TEST_DIR)/unit_cfr_stage_reset/case/exp.txt
UNIT_TESTS += unit_cfr_stage_reset

unit_halfband_FILES := dv/unit/cfr/tdpd_cfr_halfband_tb.f
unit_halfband_TOP   := tdpd_cfr_halfband_tb
unit_halfband_PREP  := $(PYTHON) dv/unit/cfr/make_halfband_case.py $(TEST_DIR)/unit_halfband/case --seed 1
unit_halfband_ARGS  := +stim=$(TEST_DIR)/unit_halfband/case/hb_stim.txt +exp=$(TEST_DIR)/unit_halfband/case/hb_exp.txt

# control outputs known after reset from unknown state, the gate-level check on the RTL
unit_reset_x_FILES := $(RTL_F) $(SVA_F) dv/gate/reset_tb.f
unit_reset_x_TOP   := tdpd_gate_reset_tb
UNIT_TESTS += unit_reset_x

unit_sup_FILES   := dv/unit/sup/tdpd_sup_tb.f
unit_sup_TOP     := tdpd_sup_tb
unit_sup_ARGS    := +trace=$(TEST_DIR)/unit_sup/verdicts.txt
unit_sup_POST    := $(PYTHON) dv/unit/sup/check_verdicts.py $(TEST_DIR)/unit_sup/verdicts.txt

unit_sup_nmse_FILES := dv/unit/sup/tdpd_sup_nmse_tb.f
unit_sup_nmse_TOP   := tdpd_sup_nmse_tb
unit_sup_nmse_PREP  := $(PYTHON) dv/unit/sup/gen_nmse_vectors.py --out $(TEST_DIR)/unit_sup_nmse/vectors.txt
unit_sup_nmse_ARGS  := +vectors=$(TEST_DIR)/unit_sup_nmse/vectors.txt

UNIT_TESTS += unit_sup unit_sup_nmse

unit_act_FILES := dv/unit/act/tdpd_act_tb.f
unit_act_TOP   := tdpd_act_tb
unit_act_PREP  := $(PYTHON) dv/unit/act/gen_act_case.py random --seed 1 --cycles 3000 --out $(TEST_DIR)/unit_act/case
unit_act_ARGS  := +case=$(TEST_DIR)/unit_act/case

unit_act_reset_FILES  := dv/unit/act/tdpd_act_tb.f
unit_act_reset_TOP    := tdpd_act_tb
unit_act_reset_PREP   := $(PYTHON) dv/unit/act/gen_act_case.py reset --seed 2 --cycles 3000 --out $(TEST_DIR)/unit_act_reset/case
unit_act_reset_ARGS   := +case=$(TEST_DIR)/unit_act_reset/case
unit_act_reset_RANDOM := tdpd_act

UNIT_TESTS += unit_act unit_act_reset

# actuator error against the float GMP, measured on the dumped output
ACT_DBC_CASES := twin_m3 twin_m7 high_order
define act_dbc_case
unit_act_dbc_$(1)_FILES := dv/unit/act/tdpd_act_tb.f
unit_act_dbc_$(1)_TOP   := tdpd_act_tb
unit_act_dbc_$(1)_PREP  := $(PYTHON) dv/unit/act/gen_act_dbc.py $(1) --out $(TEST_DIR)/unit_act_dbc_$(1)/case
unit_act_dbc_$(1)_ARGS  := +case=$(TEST_DIR)/unit_act_dbc_$(1)/case +dump=$(TEST_DIR)/unit_act_dbc_$(1)/out.hex
unit_act_dbc_$(1)_POST  := $(PYTHON) dv/unit/act/check_act_dbc.py $(TEST_DIR)/unit_act_dbc_$(1)/case $(TEST_DIR)/unit_act_dbc_$(1)/out.hex
endef
$(foreach c,$(ACT_DBC_CASES),$(eval $(call act_dbc_case,$(c))))
UNIT_TESTS += $(ACT_DBC_CASES:%=unit_act_dbc_%)

unit_cap_FILES  := dv/unit/cap/cap.f
unit_cap_TOP    := tdpd_cap_tb
unit_cap_RANDOM := tdpd_cap

# the same testbench on the ASAP7 macro models behind the RAM wrapper
unit_cap_macros_FILES := dv/unit/cap/cap.f syn/macros/macros.f
unit_cap_macros_TOP   := tdpd_cap_tb
unit_cap_macros_ARGS  := +define+TDPD_ASAP7_MACROS

UNIT_TESTS += unit_cap unit_cap_macros

PACHAR_CASES := sweep throughput stream stop saturate corners observed4 observed8 \
                observed_random
define pachar_case
unit_pachar_$(1)_FILES := dv/unit/pachar/tdpd_pachar_tb.f
unit_pachar_$(1)_TOP   := tdpd_pachar_tb
unit_pachar_$(1)_PREP  := $(PYTHON) dv/unit/pachar/gen_pachar_case.py $(1) --out $(TEST_DIR)/unit_pachar_$(1)/case.txt
unit_pachar_$(1)_ARGS  := +case=$(TEST_DIR)/unit_pachar_$(1)/case.txt
endef
$(foreach c,$(PACHAR_CASES),$(eval $(call pachar_case,$(c))))
UNIT_TESTS += $(PACHAR_CASES:%=unit_pachar_%)

LEARN_CASES := small basic cross order13 full saturate keep reset_model steps refuse stop \
               stop_writeback random clamps observed4 observed8 observed_random
define learn_case
unit_learn_$(1)_FILES := dv/unit/learn/tdpd_learn_tb.f
unit_learn_$(1)_TOP   := tdpd_learn_tb
unit_learn_$(1)_PREP  := $(PYTHON) dv/unit/learn/gen_learn_case.py $(1) --seed 1 --out $(TEST_DIR)/unit_learn_$(1)/case.txt
unit_learn_$(1)_ARGS  := +CASE=$(TEST_DIR)/unit_learn_$(1)/case.txt
endef
$(foreach c,$(LEARN_CASES),$(eval $(call learn_case,$(c))))
UNIT_TESTS += $(LEARN_CASES:%=unit_learn_%)

# cycle budgets per sample at full size and at order 13, memory 3
unit_learn_full_ARGS    += +MAX_PERIOD=48
unit_learn_order13_ARGS += +MAX_PERIOD=24

# statistics unit against its cycle model, each from a random start state
STAT_CASES := spectrum meter hist counters reset stop_edge obs_packed obs_hist_scaled obs_r2 obs_r4 obs_r8 obs_missing taps_r4
define stat_case
unit_stat_$(1)_FILES  := dv/unit/stat/tdpd_stat_tb.f
unit_stat_$(1)_TOP    := tdpd_stat_tb
unit_stat_$(1)_PREP   := $(PYTHON) dv/unit/stat/gen_stat_case.py $(1) --seed 1 --out $(TEST_DIR)/unit_stat_$(1)/case
unit_stat_$(1)_ARGS   := +case=$(TEST_DIR)/unit_stat_$(1)/case
unit_stat_$(1)_RANDOM := tdpd_stat
endef
$(foreach c,$(STAT_CASES),$(eval $(call stat_case,$(c))))
UNIT_TESTS += $(STAT_CASES:%=unit_stat_%)

# the spectrum case on the ASAP7 macro models behind the RAM wrapper
unit_stat_macros_FILES := dv/unit/stat/tdpd_stat_tb.f syn/macros/macros.f
unit_stat_macros_TOP   := tdpd_stat_tb
unit_stat_macros_PREP  := $(PYTHON) dv/unit/stat/gen_stat_case.py spectrum --seed 2 --out $(TEST_DIR)/unit_stat_macros/case
unit_stat_macros_ARGS  := +define+TDPD_ASAP7_MACROS +case=$(TEST_DIR)/unit_stat_macros/case
UNIT_TESTS += unit_stat_macros

# envelope unit against the expected stream of the specification's path
UNIT_ENV_CASES := mixed window reset sweep
define env_case
unit_env_$(1)_FILES := dv/unit/env/files.f
unit_env_$(1)_TOP   := tdpd_env_tb
unit_env_$(1)_PREP  := $$(PYTHON) dv/unit/env/gen_env_case.py $$(TEST_DIR)/unit_env_$(1)/case --scenario $(1) --seed 1
unit_env_$(1)_ARGS  := +stim=$$(TEST_DIR)/unit_env_$(1)/case/stim.txt +exp=$$(TEST_DIR)/unit_env_$(1)/case/exp.txt
endef
$(foreach c,$(UNIT_ENV_CASES),$(eval $(call env_case,$(c))))
UNIT_TESTS += $(UNIT_ENV_CASES:%=unit_env_%)

# resets in traffic from a random start state of the unit
unit_env_reset_RANDOM := tdpd_env

# a longer run of settings epochs from a random start state, on another seed
unit_env_long_FILES  := dv/unit/env/files.f
unit_env_long_TOP    := tdpd_env_tb
unit_env_long_PREP   := $(PYTHON) dv/unit/env/gen_env_case.py $(TEST_DIR)/unit_env_long/case --scenario long --seed 2
unit_env_long_ARGS   := +stim=$(TEST_DIR)/unit_env_long/case/stim.txt +exp=$(TEST_DIR)/unit_env_long/case/exp.txt
unit_env_long_RANDOM := tdpd_env
UNIT_TESTS += unit_env_long

# supply modulator and tracked PA of the testbench against the float model
# that the closed-loop post-checks use
unit_et_plant_FILES := dv/unit/et_plant/files.f
unit_et_plant_TOP   := tdpd_et_plant_tb
unit_et_plant_PREP  := $(PYTHON) dv/unit/et_plant/gen_et_plant.py --out $(TEST_DIR)/unit_et_plant/vectors.txt
unit_et_plant_ARGS  := +vectors=$(TEST_DIR)/unit_et_plant/vectors.txt
UNIT_TESTS += unit_et_plant

# observation path of the top-level testbench, R = 1 to 8 and the link modes
OBS_PATH_CASES := r1_noise r1_links r2_frac r4_arctan r8_wh r8_short links dead_adc silent \
                  dead_link overrange
define obs_path_case
unit_obs_path_$(1)_FILES := dv/unit/obs_path/files.f
unit_obs_path_$(1)_TOP   := tdpd_obs_path_tb
unit_obs_path_$(1)_PREP  := $(PYTHON) dv/unit/obs_path/gen_obs_path.py $(1) --out $(TEST_DIR)/unit_obs_path_$(1)/vectors.txt
unit_obs_path_$(1)_ARGS  := +vectors=$(TEST_DIR)/unit_obs_path_$(1)/vectors.txt
endef
$(foreach c,$(OBS_PATH_CASES),$(eval $(call obs_path_case,$(c))))
UNIT_TESTS += $(OBS_PATH_CASES:%=unit_obs_path_%)

# the update equations in float64, which catch a sign or conjugation slip
$(TEST_DIR)/learn_float/result: FORCE
	@mkdir -p $(@D)
	@if $(PYTHON) dv/unit/learn/learn_float_check.py > $(@D)/check.log 2>&1; then \
	   echo PASS > $@; else echo "FAIL check" > $@; fi
	@echo "learn_float: $$(cat $@)"
unit: $(TEST_DIR)/learn_float/result

# A unit test passes when the simulator exits with 0 and the log holds the
# closing line that its testbench prints on a pass, as a whole line.
tdpd_align_tb_PASS        := ^PASS: [0-9]+ cases$$
tdpd_align_refine_tb_PASS := ^PASS: [0-9]+ sets, longest refinement [0-9]+ cycles$$
tdpd_act_tb_PASS          := ^tdpd_act_tb: 1 passed, 0 failed$$
tdpd_cap_tb_PASS          := ^1 passed, 0 failed$$
tdpd_cfr_tb_PASS          := ^CFR unit PASS: [0-9]+ cycles compared$$
tdpd_et_plant_tb_PASS     := ^et plant tb: PASS [0-9]+ samples$$
tdpd_obs_path_tb_PASS     := ^obs path tb: PASS [0-9]+ lines$$
tdpd_cfr_stage_tb_PASS    := ^CFR stage PASS: [0-9]+ cycles compared, [0-9]+ idle beats carried a pulse$$
tdpd_cfr_halfband_tb_PASS := ^halfband PASS: [0-9]+ groups compared$$
tdpd_coef_tb_PASS         := ^tdpd_coef_tb: 1 passed, 0 failed$$
tdpd_env_tb_PASS          := ^envelope unit PASS: [0-9]+ cycles compared, [0-9]+ beats with codes, [0-9]+ beats of 0xFFFF$$
tdpd_gate_reset_tb_PASS   := ^GATE RESET PASS$$
tdpd_learn_tb_PASS        := ^learn tb: PASS$$
tdpd_pachar_tb_PASS       := ^PASS [^ ]+: [0-9]+ blocks, [0-9]+ done pulses, [0-9]+ saturated blocks$$
tdpd_regs_tb_PASS         := ^tdpd_regs_tb: 1 passed, 0 failed$$
tdpd_stat_tb_PASS         := ^PASS: [0-9]+ checks passed, 0 failed$$
tdpd_sup_tb_PASS          := ^PASS tdpd_sup_tb$$
tdpd_sup_nmse_tb_PASS     := ^PASS tdpd_sup_nmse_tb: [0-9]+ vectors$$

# $(call unit_passed,NAME,LOG) for the test unit_NAME, false for a top without a pattern above
unit_passed = test -n '$($(unit_$(1)_TOP)_PASS)' && grep -Eq '$($(unit_$(1)_TOP)_PASS)' $(2)

unit: $(UNIT_TESTS:%=$(TEST_DIR)/%/result)

$(TEST_DIR)/unit_%/result: $(TEST_DIR)/unit_%/prepared FORCE
	@rm -f $@
	@if ! $(call prepared,$(@D)); then echo "FAIL prep" > $@; exit 0; fi; \
	 if $(if $(unit_$*_RANDOM),$(call sim_run_random,$(unit_$*_FILES),$(unit_$*_TOP),$(unit_$*_ARGS),$(@D)/sim.log,$(unit_$*_RANDOM)),$(call sim_run,$(unit_$*_FILES),$(unit_$*_TOP),$(unit_$*_ARGS),$(@D)/sim.log)) \
	    && $(call unit_passed,$*,$(@D)/sim.log); then \
	   echo PASS > $@; else echo "FAIL sim" > $@; fi
	@$(if $(unit_$*_POST),if grep -q PASS $@; then \
	   $(unit_$*_POST) > $(@D)/post.log 2>&1 || $(call check_failure,$(@D)/post.log) > $@; fi)
	@echo "unit_$*: $$(cat $@)"

# -----------------------------------------------------------------------------
# Top-level cases
# -----------------------------------------------------------------------------
TOP_CASES := $(shell $(PYTHON) dv/model/make_case.py list | cut -d' ' -f1)
TOP_FILES := $(RTL_F) $(SVA_F) $(TB_F)

# closing line of the top-level testbench on a pass
CASE_PASS := ^CASE [^ ]+ PASS$$

# supply stream cases, which make env runs alone with their summary
ENV_CASES := $(filter env_%,$(TOP_CASES))

.PHONY: env
env: case-list $(ENV_CASES:%=$(TEST_DIR)/%/result)
	@$(PYTHON) dv/summary.py --part $(TEST_DIR) $(sort $(ENV_CASES))

# An empty list means that the generator did not start, which must not pass
# as a run with no cases.
.PHONY: case-list
case-list:
	@test $(words $(TOP_CASES)) -gt 0 || { echo "test: the case generator lists no case"; exit 1; }

STATIC_CASES := $(patsubst dv/tests/cases/%/cmd.txt,%,$(wildcard dv/tests/cases/*/cmd.txt))

# static cases run again from a random start state of the whole design
RANDOM_START_CASES := reset_traffic reset_first_access reg_reset_values reset_one_edge

top: case-list $(TOP_CASES:%=$(TEST_DIR)/%/result) $(STATIC_CASES:%=$(TEST_DIR)/static_%/result) \
     $(RANDOM_START_CASES:%=$(TEST_DIR)/random_start_%/result)

$(TEST_DIR)/random_start_%/result: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@cp -r dv/tests/cases/$*/. $(@D)/
	@if $(call sim_run_random,$(TOP_FILES),tdpd_tb,+case=$(abspath $(@D)),$(@D)/sim.log,tdpd_top) \
	    && grep -Eq '$(CASE_PASS)' $(@D)/sim.log; then \
	   echo PASS > $@; else echo "FAIL sim" > $@; fi
	@echo "random_start_$*: $$(cat $@)"

# A static case is a committed folder that needs no model output.
$(TEST_DIR)/static_%/result: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@cp -r dv/tests/cases/$*/. $(@D)/
	@if $(call sim_run,$(TOP_FILES),tdpd_tb,+case=$(abspath $(@D)),$(@D)/sim.log) \
	    && grep -Eq '$(CASE_PASS)' $(@D)/sim.log; then \
	   echo PASS > $@; else echo "FAIL sim" > $@; fi
	@echo "static_$*: $$(cat $@)"

# A case passes when the generator, the testbench and the post-check pass.
$(TEST_DIR)/%/result: $(TEST_DIR)/%/prepared FORCE
	@rm -f $@
	@if ! $(call prepared,$(@D)); then \
	   echo "FAIL prep" > $@; \
	 elif ! $(call sim_run,$(TOP_FILES),tdpd_tb,+case=$(abspath $(@D)) \
	        +max_cycles=$$($(PYTHON) -c 'import json,sys; print(json.load(open(sys.argv[1])).get("max_cycles", 2000000))' $(@D)/case.json),$(@D)/sim.log) \
	      || ! grep -Eq '$(CASE_PASS)' $(@D)/sim.log; then \
	   echo "FAIL sim" > $@; \
	 elif ! $(PYTHON) dv/model/check_case.py $* $(@D) > $(@D)/check.log 2>&1; then \
	   $(call check_failure,$(@D)/check.log) > $@; \
	 else \
	   echo PASS > $@; \
	 fi
	@echo "$*: $$(cat $@)"

.PHONY: FORCE
FORCE:
