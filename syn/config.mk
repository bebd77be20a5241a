HSD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = hsd_top
export DESIGN_NICKNAME = hsd_reduced
export PLATFORM = asap7

# reduced build of the same rtl
export VERILOG_FILES = $(addprefix $(HSD_ROOT)/,$(filter %.sv,$(shell cat $(HSD_ROOT)/rtl/hsd.f)))
export VERILOG_DEFINES = -D HSD_REDUCED_BUILD
export SDC_FILE = $(HSD_ROOT)/syn/hsd.sdc

# The derotation and reciprocal square root tables (30,720 and 4,608 bits) are
# constants built in logic, so the limit is raised above them. Every RAM goes to
# macros through the wrapper.
export SYNTH_MEMORY_MAX_BITS = 32768

# channel store, ru table and a priori buffer macros
HSD_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(HSD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HSD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Units that synthesis keeps as modules with the ports of the RTL, so that the
# equivalence check can take the netlist one unit at a time. A flat netlist
# of the whole build gave no answer in 30 minutes.
# The tree's enumerators, their lists and the merges are kept too, since the tree
# as one unit gave no answer in 1,500 s, also through a synthesis of its own.
export HSD_KEPT_UNITS = hsd_ingress hsd_chstore hsd_sqr hsd_rotate hsd_sincos_table hsd_rotate_setup \
  hsd_tree hsd_llr hsd_egress hsd_timing hsd_regs hsd_sqr_rot_complex hsd_sqr_rot_noise \
  hsd_enum hsd_enum_list hsd_kbest

# Kept units proved through a synthesis of the unit alone. The multipliers of
# the rotate unit and of the QR's rotations gave no answer against the rtl in
# 1,500 s, while the unit's own netlist, built with the same operators, is
# proved with its stage hints and then paired register by register with the
# unit in the full netlist. The QR's rotations have no parameters, so each is
# one module in the netlist, and the QR's own job boxes them.
# The enumerator's list unit is chained too. Its job against the rtl held the
# top, the tree and all four enumerators around it, and gave no answer in
# 1,500 s, while the list alone with its stage hints answers in 17 s.
# The rotate setup took 1,114 s of its 1,500 s against the rtl on one thread,
# and answers in 8 s through its own synthesis.
export HSD_CHAINED_UNITS = hsd_rotate hsd_sqr_rot_complex hsd_sqr_rot_noise hsd_enum_list hsd_rotate_setup

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(HSD_ROOT)/syn/pnr_macros.tcl

# timing repair
export HOLD_SLACK_MARGIN = 10
# Hold buffers on the port paths are sized at the fast corner and cost about
# three times their delay at the slow one. Setup repair keeps 80 ps in hand,
# since the routed parasitics took up to 61 ps from an APB input path.
export SETUP_SLACK_MARGIN = 80

# per-corner signoff figures for the report reader
export POST_FINAL_REPORT_TCL = $(HSD_ROOT)/syn/pnr_signoff.tcl
