# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

# Verilator counts lines and branches, so the tests run a second time under
# it. Each run takes the inputs that its test prepared as hard links, and
# does not wait for the test's own run.

COV_DIR   := $(BUILD)/cov
COV_JOBS  ?= 2
# The run-once code is compiled without optimization, because at -Os the
# compiler spends over twenty minutes on the top testbench's initial blocks.
# The C++ files are joined into one file of each kind, which took 11 % less
# CPU time than separate files for the top testbench. Its fast code at -O2
# doubled the build for a run 9 % shorter, so it stays at -O1.
COV_FLAGS := --binary --timing --coverage-line --coverage-user --assert --timescale 1ps/1ps \
             --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O2 --output-groups 1 \
             -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" rtl/lint_waivers.vlt dv/cov_config.vlt

# Under make -j the compiler runs take job slots from make, and otherwise
# COV_JOBS at a time.
cov_build_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(COV_JOBS))

# Runs left out of the coverage run, each with its reason in "Tamarisk-DPD
# verification", section "Line and branch coverage".
COV_SKIP := loop_learn_wh loop_learn_cfr loop_learn_et loop_learn_subnyq loop_pa_step loop_diverge learn_arctan \
            unit_cap_macros unit_cfr_macros unit_stat_macros

COV_UNIT := $(filter-out $(COV_SKIP),$(UNIT_TESTS))
COV_TOP  := $(filter-out $(COV_SKIP),$(TOP_CASES))
# the longest runs first, as in make test
COV_LONG := $(filter $(COV_TOP),$(LONG_CASES))
COV_RUNS := $(COV_LONG) $(COV_UNIT) $(filter-out $(COV_LONG),$(COV_TOP)) $(STATIC_CASES:%=static_%) \
            $(RANDOM_START_CASES:%=random_start_%)

# one binary for every testbench top
COV_TOPS := tdpd_tb $(sort $(foreach t,$(COV_UNIT),$($(t)_TOP)))

.PHONY: coverage cov-build
cov-build: $(COV_TOPS:%=$(COV_DIR)/bin/%/done)

coverage: $(COV_RUNS:%=$(COV_DIR)/run/%/result)
	@$(PYTHON) dv/cov_summary.py $(COV_DIR) $(COV_RUNS)

# cov-overlap reads the runs that make coverage left in COV_DIR, merges them
# with and without each long run of COV_CANDIDATES, and names those that add
# no line, branch or cover bin. It runs nothing, and fails where a run is
# missing or failed.
COV_CANDIDATES ?= learn_mode_changes learn_zero_tone learn_obs_faults loop_char_wh

.PHONY: cov-overlap
cov-overlap:
	@$(PYTHON) dv/cov_overlap.py $(COV_DIR) --runs $(COV_RUNS) --candidates $(COV_CANDIDATES)

$(COV_DIR)/bin/tdpd_tb/done:
	@mkdir -p $(@D)
	@verilator $(COV_FLAGS) $(cov_build_jobs) --top-module tdpd_tb -f $(RTL_F) -f $(SVA_F) -f $(TB_F) \
	   --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 \
	   || { tail -20 $(@D)/build.log; exit 1; }
	@rm -rf $(@D)/obj
	@touch $@

# unit testbench tops, each built from the file list of its first test
cov_unit_files = $($(firstword $(foreach t,$(COV_UNIT),$(if $(filter $(1),$($(t)_TOP)),$(t))))_FILES)

$(COV_DIR)/bin/%/done:
	@mkdir -p $(@D)
	@verilator $(COV_FLAGS) $(cov_build_jobs) --top-module $* $(foreach f,$(call cov_unit_files,$*),-f $(f)) \
	   --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 \
	   || { tail -20 $(@D)/build.log; exit 1; }
	@rm -rf $(@D)/obj
	@touch $@

# Each unit run names its binary as an explicit prerequisite. Without it
# make takes the top-level rule below for a unit run whose binary is not
# built yet, because a prerequisite of a pattern rule that no rule names
# does not count as one that ought to exist.
$(foreach t,$(COV_UNIT),$(eval $(COV_DIR)/run/$(t)/result: $(COV_DIR)/bin/$($(t)_TOP)/done))

# A run fails when its inputs were not prepared or its testbench fails under
# Verilator. A unit run takes the plusargs of its test with the test's folder
# replaced by its own. Random start tests start from random register values.
cov_random_args = +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)
cov_unit_paths  = $(subst $(TEST_DIR)/unit_$(1)/,$(COV_DIR)/run/unit_$(1)/,$(2))

.SECONDEXPANSION:

$(COV_DIR)/run/unit_%/result: $$(COV_DIR)/bin/$$(unit_$$*_TOP)/done $(TEST_DIR)/unit_%/prepared FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@if ! $(call link_prepared,$(TEST_DIR)/unit_$*,$(@D)); then \
	   echo "FAIL prep" > $@; \
	 elif $(COV_DIR)/bin/$(unit_$*_TOP)/sim $(call cov_unit_paths,$*,$(unit_$*_ARGS)) \
	      $(if $(unit_$*_RANDOM),$(cov_random_args)) \
	      +verilator+coverage+file+$(abspath $(@D))/coverage.dat > $(@D)/sim.log 2>&1 \
	    && $(call unit_passed,$*,$(@D)/sim.log); then \
	   echo PASS > $@; else echo "FAIL sim" > $@; fi
	@echo "coverage unit_$*: $$(cat $@)"

$(COV_DIR)/run/static_%/result: $(COV_DIR)/bin/tdpd_tb/done FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@cp -r dv/tests/cases/$*/. $(@D)/
	@$(call cov_top_run,$(@D),)
	@echo "coverage static_$*: $$(cat $@)"

$(COV_DIR)/run/random_start_%/result: $(COV_DIR)/bin/tdpd_tb/done FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@cp -r dv/tests/cases/$*/. $(@D)/
	@$(call cov_top_run,$(@D),$(cov_random_args))
	@echo "coverage random_start_$*: $$(cat $@)"

$(COV_DIR)/run/%/result: $(COV_DIR)/bin/tdpd_tb/done $(TEST_DIR)/%/prepared FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@if ! $(call link_prepared,$(TEST_DIR)/$*,$(@D)); then \
	   echo "FAIL prep" > $@; \
	 else \
	   $(call cov_top_run,$(@D),+max_cycles=$$($(PYTHON) -c 'import json,sys; print(json.load(open(sys.argv[1])).get("max_cycles", 2000000))' $(@D)/case.json)); \
	 fi
	@echo "coverage $*: $$(cat $@)"

# $(call cov_top_run,DIR,PLUSARGS) sends the output and supply dumps that
# cmd.txt names to /dev/null, because no coverage run reads them and a long
# case dumps 35 bytes a cycle.
cov_top_run = for name in $$(awk '$$1 == "dump" || $$1 == "env_dump" {print $$2}' $(1)/cmd.txt); do \
                ln -sf /dev/null $(1)/$$name; done; \
              if $(COV_DIR)/bin/tdpd_tb/sim +case=$(abspath $(1)) $(2) \
                   +verilator+coverage+file+$(abspath $(1))/coverage.dat > $(1)/sim.log 2>&1 \
                 && grep -Eq '$(CASE_PASS)' $(1)/sim.log; then \
                echo PASS > $(1)/result; else echo "FAIL sim" > $(1)/result; fi
