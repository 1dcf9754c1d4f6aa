# Commands of the team's simulator and synthesis tools, used by the Makefile.

# SIMULATION
# $(call sim_run,SOURCES,TOP,SEED,PLUSARGS)
sim_run = poppy sim $(1) --top $(2) --seed $(3) $(4)

# Unit testbenches give their delays in nanoseconds
SIM_UNIT_FLAGS = --timescale 1ns/1ps

# Random start state of every register of the design under test
SIM_RANDOM_INIT = --two-state=random:$(SEED) --two-state-module cps_top

# SYNTHESIS LINT
# The clock gate wrapper holds the design's only latch and stays a black box.
# $(call elab_lint,TOP,FILELIST,MACRO MODELS,DEFINES)
elab_lint = gatesyn lint --top $(1) --rules chip --no-latches --blackbox cps_clock_gate $(addprefix --ours ,$(3)) $(4) -f $(2)
