# Commands of the team's simulator, synthesis, router and equivalence checker.
# The Makefile includes this file; nothing outside tools/ names these tools.

SIM_HOOK := $(ROOT)/tools/sim_run.sh

# Elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --rules chip --no-latches

# Synthesis at the slow corner with RAM macros (tools/synth.tcl).
# $(call synth_run,TOP,FILE LISTS,PARAMETERS,OUTPUT FOLDER)
SYNTH_CMD = gatesyn
SYNTH_TCL := $(ROOT)/tools/synth.tcl
synth_run = mkdir -p $(4) && cd $(ROOT) && \
  TMPDIR=/tmp SYN_TOP=$(1) SYN_LISTS="$(2)" SYN_PARAMS="$(3)" \
  SYN_SDC=syn/bdg_top.sdc SYN_OUT=$(4) SYN_THREADS=$(JOBS) \
  $(SYNTH_CMD) $(SYNTH_TCL) > $(4)/synth.log 2>&1 \
  || { tail -30 $(4)/synth.log; exit 1; }; \
  grep -E 'FLOW-04[0-2]|ERROR' $(4)/synth.log; \
  sed -n '2,6p' $(4)/results.rpt

# Layout under OpenROAD-flow-scripts with the router as its OpenROAD.
# $(call pnr_run,WORK FOLDER,UNIT,NETLIST,FLOW TARGET)
PNR_EXE := $(shell command -v laypnr)
pnr_run = mkdir -p $(1) && cd $(1) && \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(1) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
  BDG_ROOT=$(ROOT) BDG_UNIT=$(2) BDG_NETLIST=$(3) $(4)
