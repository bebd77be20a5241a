package hsd_ingress_pkg;
  import hsd_pkg::*;

  // tag of a tone, laid out as in the a priori tuser
  typedef struct packed {
    logic [PPDU_NUM_W-1:0] ppdu;
    logic [SYMCNT_W-1:0]   symbol;
    logic [TONE_W-1:0]     tone;
  } ap_tag_t;

  // Tags that a head is compared with: the ppdu and symbol fields of the open symbol's start beat (registered)
  // or of the beat at the data port, with t the next tone of the open symbol. Every head is compared with all of
  // them at once, so no wide compare sits behind a selection. The first AP_CARRIED are the tags that a data beat
  // at the port carries, and only they are also compared for equality.
  typedef enum logic [1:0] {
    AT_TONE        = 2'd0,  // open symbol, t
    AT_START       = 2'd1,  // port, 0
    AT_TONE_AFTER  = 2'd2,  // open symbol, t + 1
    AT_START_AFTER = 2'd3   // port, 1
  } ap_target_e;

  localparam int AP_TARGETS = 4;
  localparam int AP_CARRIED = 2;

endpackage
