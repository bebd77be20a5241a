# flow tools, see tools/README.rst
FLOW_TOOLS := gatesyn poppy

# four-state run of a testbench: file list, seed
fourstate_run = poppy sim --timescale 1ns/1ps -f $(1) --top tb --seed $(2)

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
  fakeram7_2048x39.lib fakeram7_256x32.lib)

# share of the period that synthesis builds for, the rest is kept for layout
SYNTH_AIM ?= 0.92

SYNTH_COMMAND = SYNTH_AIM='$(SYNTH_AIM)' SYNTH_TOP='$(SYNTH_TOP)' SYNTH_OUT='$(SYNTH_DIR)' SYNTH_SDC='$(SYNTH_SDC)' \
  SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_FILES='$(RTL_LIST)' SYNTH_LIBS='$(SYNTH_LIBS)' \
  SYNTH_CLOCK='$(SYNTH_CLOCK)' SYNTH_RESET='$(SYNTH_RESET)' SYNTH_APB_PORTS='$(SYNTH_APB_PORTS)' \
  SYNTH_KEEP='$(SYNTH_KEEP)' SYNTH_PARAMS='$(SYNTH_PARAMS)' SYNTH_FREEZE='$(SYNTH_FREEZE)' \
  gatesyn tools/synth.tcl

SYNTH_REPORT_COMMAND = python3 tools/synth_report.py $(SYNTH_DIR) --top $(SYNTH_TOP) \
  --port-rule $(if $(filter hsd_top,$(SYNTH_TOP)),apb-only,list) $(if $(strip $(SYNTH_FREEZE)),--freeze) \
  --split u_tree
