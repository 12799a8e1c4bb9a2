# Commands of the team's simulator, synthesis, router and equivalence checker.
# The Makefile includes this file; nothing outside tools/ names these tools.

SIM_HOOK := $(ROOT)/tools/sim_run.sh

# Elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --rules chip --no-latches

# Synthesis of the whole design at the slow corner
SYNTH_CMD = gatesyn
