# Commands of the team's simulator, synthesis, router and equivalence checker.
# The Makefile includes this file; nothing outside tools/ names these tools.

SIM_HOOK := $(ROOT)/tools/sim_run.sh

# Elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --rules chip --no-latches

# Synthesis at the slow corner with RAM macros (tools/synth.tcl).
# $(call synth_run,TOP,FILE LISTS,PARAMETERS,OUTPUT FOLDER)
# synth_in does the same in another source tree, such as an earlier commit's,
# and with a STAGES folder also writes the inner stages, which leave the
# netlist as it is.
# $(call synth_in,TREE,TOP,FILE LISTS,PARAMETERS,OUTPUT FOLDER[,STAGES])
SYNTH_CMD = gatesyn
SYNTH_TCL := $(ROOT)/tools/synth.tcl
SYNTH_STAGED = -e 'rename synthesize synthesize_plain' \
  'proc synthesize {args} {synthesize_plain {*}$$args -stages $$::env(SYN_STAGES)}' \
  "source $(SYNTH_TCL)"
synth_in = mkdir -p $(5) && cd $(1) && \
  TMPDIR=/tmp SYN_TOP=$(2) SYN_LISTS="$(3)" SYN_PARAMS="$(4)" \
  SYN_SDC=syn/bdg_top.sdc SYN_OUT=$(5) SYN_THREADS=$(JOBS) $(if $(6),SYN_STAGES=$(6)) \
  $(SYNTH_CMD) $(if $(6),$(SYNTH_STAGED),$(SYNTH_TCL)) > $(5)/synth.log 2>&1 \
  || { tail -30 $(5)/synth.log; exit 1; }; \
  grep -E 'FLOW-04[0-2]|ERROR' $(5)/synth.log; \
  sed -n '2,6p' $(5)/results.rpt
synth_run = $(call synth_in,$(ROOT),$(1),$(2),$(3),$(4))

# Layout under OpenROAD-flow-scripts with the router as its OpenROAD.
# $(call pnr_run,WORK FOLDER,UNIT,NETLIST,FLOW TARGET)
PNR_EXE := $(shell command -v laypnr)
pnr_run = mkdir -p $(1) && cd $(1) && \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(1) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
  BDG_ROOT=$(ROOT) BDG_UNIT=$(2) BDG_NETLIST=$(3) $(4)

# Netlist simulation from X with the ASAP7 cell models, timing off.
# $(call gates_sim,FILE LIST,TOP,NETLIST,SEED,LOG,OPTIONS)
GATES_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELLS = $(wildcard $(GATES_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATES_CELL_DIR)/empty.v
gates_sim = cd $(ROOT) && { /usr/bin/time -f 'simulator: %e s, %M kB' \
  poppy sim -nospecify --threads $(JOBS) --build-threads $(JOBS) -f $(1) $(3) $(addprefix -v ,$(GATES_CELLS)) --top $(2) --seed $(4) $(6) \
  > $(5) 2>&1; code=$$?; tail -3 $(5); $(PYTHON) scripts/sim_verdict.py $(5) $$code; }

# Equivalence of a routed unit to its RTL (tools/eqcheck_unit.sh)
# $(call equiv_run,UNIT,ROUTED NETLIST,WORK FOLDER,LIBRARIES,PARAMETERS)
# equiv_in proves a netlist against the RTL of another source tree, which
# must hold rtl/, syn/ and tools/synth.tcl. Where the netlist was synthesized
# from other RTL, LADDER is the ladder.txt of the stages of that run.
# $(call equiv_in,TREE,UNIT,NETLIST,WORK FOLDER,LIBRARIES,PARAMETERS[,LADDER])
EQCHECK_UNIT := $(ROOT)/tools/eqcheck_unit.sh
EQUIV_BUDGET_S ?= 1800
equiv_in = cd $(1) && $(if $(7),EQUIV_OWN_LADDER=$(7)) \
  $(EQCHECK_UNIT) $(2) $(3) $(4) $(JOBS) $(EQUIV_BUDGET_S) "$(6)" $(5)
equiv_run = $(call equiv_in,$(ROOT),$(1),$(2),$(3),$(4),$(5))
