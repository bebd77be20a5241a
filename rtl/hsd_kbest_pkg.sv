package hsd_kbest_pkg;

  typedef logic [hsd_pkg::N_LEVEL-1:0][hsd_pkg::SYM_W-1:0] path_t;

  typedef struct packed {
    logic                             valid;
    logic [hsd_pkg::PD_W-1:0]         distance;
    logic signed [hsd_pkg::SYM_W-1:0] symbol;
  } child_t;

  // a child together with the rank of the list it came from
  typedef struct packed {
    logic [hsd_pkg::KIDX_W-1:0] index;
    child_t                     child;
  } pick_t;

  // merge state of one list: the head, the child after it, and the two rays
  // holding every child past those two
  typedef struct packed {
    logic [hsd_pkg::KIDX_W-1:0] index;
    logic                       up;
    child_t                     head;
    child_t                     next;
    hsd_pkg::ray_t              toward;
    hsd_pkg::ray_t              away;
  } list_state_t;

  typedef logic [hsd_pkg::PD_W+hsd_pkg::KIDX_W:0] key_t;

  // merge order: valid before invalid, then distance, then list rank
  function automatic key_t order_key(input logic valid, input logic [hsd_pkg::PD_W-1:0] distance,
                                     input logic [hsd_pkg::KIDX_W-1:0] index);
    return {!valid, valid ? distance : '0, index};
  endfunction

endpackage
