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
LINT_DEFINES := "" TDPD_ASAP7_MACROS

lint:
	@mkdir -p $(BUILD)/lint
	@for d in $(LINT_DEFINES); do \
	  flag=$${d:+-D$$d}; \
	  echo "lint: verilator $$flag"; \
	  verilator --lint-only -Wall $$flag --top-module $(TOP) -f $(RTL_F) -f $(SVA_F) \
	    rtl/lint_waivers.vlt || exit 1; \
	  echo "lint: slang $$flag"; \
	  slang -q $$flag --top $(TOP) -f $(RTL_F) -f $(SVA_F) || exit 1; \
	done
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
# Tests
# -----------------------------------------------------------------------------
include dv/tests.mk

test: unit top
	@$(PYTHON) dv/summary.py $(BUILD)/test

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOLS_CHECK)

# -----------------------------------------------------------------------------
# Planted faults (deliberate test bugs, applied to copies under build/mutants)
# -----------------------------------------------------------------------------
.PHONY: mutants
mutants:
	@$(PYTHON) dv/mutants/mutate.py run
