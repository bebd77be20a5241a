package hsd_ingress_pkg;
  import hsd_pkg::*;

  // tag of a tone, laid out as in the a priori tuser
  typedef struct packed {
    logic [PPDU_NUM_W-1:0] ppdu;
    logic [SYMCNT_W-1:0]   symbol;
    logic [TONE_W-1:0]     tone;
  } ap_tag_t;

  // a tone in the data slice, with everything the port decided for it
  typedef struct packed {
    logic [N_RX-1:0][CPLX_W-1:0] y;
    logic [TONE_W-1:0]           tone;
    logic                        skip;
    logic                        start;
    logic                        ppdu;
    logic                        cut;
    logic                        last_tone;
    logic [SYMCNT_W-1:0]         symbol;
    logic [PHASE_W-1:0]          phase;
    logic [SLOPE_W-1:0]          slope;
    logic                        bank;
    logic                        channel;
    ap_tag_t                     tag;
    logic                        framing_error;
    logic                        missing_channel;
    logic                        swap;
  } tone_entry_t;

endpackage
