# ----------------------------------------------------------------------------
# tools.mk : commands of the simulator, synthesis, router and equivalence tool
# ----------------------------------------------------------------------------

# Simulator (Poppy)
SIM         ?= poppy
SIM_BUILD   ?= $(BUILD)/sim

# Elaboration check (gatesyn lint): refuses latches, loops, undriven and multiply driven nets
ELAB_TOOL   ?= gatesyn
elab_cmd     = $(ELAB_TOOL) lint --top $(2) --rules chip --no-latches -f $(1)

# One simulation: tools/run_sim.sh NAME FILELIST TOP DUT_MODULE SEED [PLUSARGS..]
RUN_SIM     ?= tools/run_sim.sh
