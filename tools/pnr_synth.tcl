# Registers keep their own polarity so that eqcheck pairs them. Macros stay even
# where the reduced record leaves a channel store column unread, as in the reference.
set_design_rules -same_polarity -keep_macros

# reset clears x in a four-state run of the gates
set_reset_gates -where_needed
