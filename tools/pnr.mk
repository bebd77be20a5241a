# layout of the reduced build: laypnr runs the stock flow, gatesyn builds its netlist

FLOW_TOOLS += laypnr eqcheck
PNR_CORES ?= 2

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_BUILD)) NUM_CORES=$(PNR_CORES) \
  OPENROAD_EXE=$$(command -v laypnr) PNR_TOOL=laypnr \
  SYNTH_GATESYN_TCL=$(abspath tools/pnr_synth.tcl)

# gatesyn's own flow script, on the variables that the flow exports, building for the same share of the
# period as the unit runs (SYNTH_AIM), since it otherwise spends every spare ps on area and the layout misses
pnr_synthesis = (PRESERVE_PATHS=1 $(PNR_FLOW) vars >/dev/null && \
  source $(PNR_OBJECTS)/vars.sh && TMPDIR=/tmp SYNTH_GATESYN_FIGURES='aim $(SYNTH_AIM)' gatesyn --orfs)


# make pnr proves every job: EQCHECK_ONLY picks jobs only where pnr-equivalence runs as a goal of its own,
# and the marker reaches the sub-make of pnr through the environment.
ifneq ($(filter pnr,$(MAKECMDGOALS)),)
export PNR_EVERY_EQUIVALENCE_JOB := 1
endif

# Equivalence of the routed netlist with the reduced rtl, through gatesyn's netlist. The flow's variables
# are written again first, so that a change of the chained units since the layout holds; a change of the
# kept units fails in the plan, since the netlist no longer fits it.
pnr_equivalence = PRESERVE_PATHS=1 $(PNR_FLOW) vars >/dev/null && \
  EQCHECK_ONLY='$(if $(PNR_EVERY_EQUIVALENCE_JOB),,$(EQCHECK_ONLY))' \
  tools/pnr_equivalence.sh $(PNR_OBJECTS)/vars.sh $(PNR_RESULTS)/1_2_yosys.v \
  $(PNR_RESULTS)/6_final.v $(PNR_BUILD)/equivalence $(REDUCED_LIST)

# gate-level four-state run of a testbench: file list, seed
gate_run = poppy sim --timescale 1ns/1ps -nospecify -f $(1) --top tb --seed $(2)
