# flow tools, see tools/README.rst
FLOW_TOOLS := gatesyn poppy

# four-state run of a testbench: file list, seed
fourstate_run = poppy sim --timescale 1ns/1ps -f $(1) --top tb --seed $(2)

# the macro models are read as trusted files and kept as boxes, one module per file of the same name
ELAB_TRUSTED = $(shell cat $(MODEL_LIST))
ELAB_BLACKBOX = $(basename $(notdir $(ELAB_TRUSTED)))

ELAB_COMMAND = gatesyn lint --top hsd_top --rules chip --no-latches \
  $(addprefix --ours ,$(ELAB_TRUSTED)) $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(RTL_LIST)
