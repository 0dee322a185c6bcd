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
