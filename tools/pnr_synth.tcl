# Registers keep their own polarity so that eqcheck pairs them. Macros stay even
# where the reduced record leaves a channel store column unread, as in the reference.
set_design_rules -same_polarity -keep_macros

# reset clears x in a four-state run of the gates
set_reset_gates -where_needed

# Units stay modules with the ports of the rtl, so that eqcheck can prove the
# netlist one unit at a time against a reference with the other units boxed.
set_keep_hierarchy -ports {*}$::env(HSD_KEPT_UNITS)
