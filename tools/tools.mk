# flow tools, see tools/README.rst
FLOW_TOOLS := gatesyn poppy

# four-state run of a testbench: file list, seed; FOURSTATE_FIRST_ERROR=1 ends the run at its first error
fourstate_run = poppy sim --timescale 1ns/1ps $(if $(filter 1,$(FOURSTATE_FIRST_ERROR)),--stop-after-errors 1) \
  -f $(1) --top tb --seed $(2)

# true when a four-state log holds a message of the simulation itself, which poppy prints only once the compile
# has passed: a failed run without one stopped in compilation
fourstate_simulated = grep -qE '^(ERROR|FATAL): |^[0-9]+ passed, [0-9]+ failed$$' $(1)

# the macro models are read as trusted files and kept as boxes, one module per file of the same name
ELAB_TRUSTED = $(shell cat $(MODEL_LIST))
ELAB_BLACKBOX = $(basename $(notdir $(ELAB_TRUSTED)))

# synthesis lint of one build: file list
elab_command = gatesyn lint --top hsd_top --rules chip --no-latches \
  $(addprefix --ours ,$(ELAB_TRUSTED)) $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(1)

# synthesis at the ASAP7 slow corner: RVT standard cells first (they set the time unit), then the macros
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_2048x39.lib fakeram7_256x32.lib fakeregfile_128x64.lib)

# share of the period that synthesis builds for, the rest is kept for layout
SYNTH_AIM ?= 0.92

SYNTH_COMMAND = SYNTH_AIM='$(SYNTH_AIM)' SYNTH_TOP='$(SYNTH_TOP)' SYNTH_OUT='$(SYNTH_DIR)' SYNTH_SDC='$(SYNTH_SDC)' \
  SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_FILES='$(SYNTH_LIST)' SYNTH_LIBS='$(SYNTH_LIBS) $(SYNTH_BOX_LIBS)' \
  SYNTH_CLOCK='$(SYNTH_CLOCK)' SYNTH_RESET='$(SYNTH_RESET)' SYNTH_APB_PORTS='$(SYNTH_APB_PORTS)' \
  SYNTH_KEEP='$(SYNTH_KEEP)' SYNTH_PARAMS='$(SYNTH_PARAMS)' SYNTH_FREEZE='$(SYNTH_FREEZE)' \
  SYNTH_BOXES='$(SYNTH_BOXES)' SYNTH_KEEP_APART='$(SYNTH_KEEP_APART)' SYNTH_APART='$(SYNTH_APART)' SYNTH_EDGES='$(if $(filter hsd_top,$(SYNTH_TOP)),0,1)' \
  gatesyn tools/synth.tcl

# a box takes its ports at the build's sizes and the timing of one flip-flop on every pin
SYNTH_BOX_FLOP := DFFHQNx1_ASAP7_75t_R
SYNTH_BOX_FLOP_LIB = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_BOX_LIBS = $(foreach box,$(SYNTH_BOXES),$(SYNTH_DIR)/$(box).lib)
SYNTH_BOX_COMMAND = (for box in $(SYNTH_BOXES); do \
    gatesyn ports --top $$box -o $(SYNTH_DIR)/$$box.ports.json -f $(SYNTH_LIST) && \
    python3 tools/synth_box.py $(SYNTH_DIR)/$$box.ports.json --module $$box --library $(SYNTH_BOX_FLOP_LIB) \
      --flop $(SYNTH_BOX_FLOP) --clock $(SYNTH_CLOCK) -o $(SYNTH_DIR)/$$box.lib || exit 1; \
  done)

SYNTH_REPORT_COMMAND = python3 tools/synth_report.py $(SYNTH_DIR) --top $(SYNTH_TOP) \
  --port-rule $(if $(filter hsd_top,$(SYNTH_TOP)),apb-only,list) $(if $(strip $(SYNTH_FREEZE)),--freeze) \
  $(if $(strip $(SYNTH_BOXES)),--boxes $(SYNTH_BOXES)) --period $(SYNTH_PERIOD) $(if $(strip $(SYNTH_KEEP)),--units $(SYNTH_KEEP))

SYNTH_JOINT_REPORT_COMMAND = python3 tools/synth_report.py $(SYNTH_SPLIT_REST_DIR) --top hsd_top --port-rule apb-only \
  --freeze --boxes $(SYNTH_SPLIT_BOXES) $(foreach box,$(SYNTH_SPLIT_BOXES),--box-run $(box)=$(call SYNTH_BOX_RUN_DIR,$(box))) \
  --summary $(SYNTH_SPLIT_DIR)/summary.txt --period $(SYNTH_PERIOD) --units $(SYNTH_UNITS)
