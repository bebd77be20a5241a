module hsd_ingress_apriori
  import hsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // a priori port
    input  logic                  i_ap_tvalid,
    output logic                  o_ap_tready,
    input  logic [AP_TDATA_W-1:0] i_ap_tdata,
    input  logic [AP_TKEEP_W-1:0] i_ap_tkeep,
    input  logic [AP_TUSER_W-1:0] i_ap_tuser,
    input  logic                  i_ap_tlast,

    // registers, now and after this cycle's write and commit
    input logic i_ap_enable,
    input logic i_ap_enable_shadow,
    input logic i_commit_pending,
    input logic i_ap_enable_next,
    input logic i_ap_enable_shadow_next,
    input logic i_commit_pending_next,

    // data beat at the port in this cycle
    input logic i_beat_valid,
    input logic i_beat_tone,
    input logic i_beat_start,
    input logic i_beat_ppdu,
    input logic i_beat_final,
    input logic i_accept,
    input logic i_symbol_open_next,

    // join
    output logic                  o_ready_next,
    output logic                  o_joined,
    output logic [AP_TDATA_W-1:0] o_bytes,
    output logic                  o_framing_error
);

  localparam int SLICE_DEPTH = 2;
  localparam int SLICE_COUNT_W = $clog2(SLICE_DEPTH + 1);

  typedef struct packed {
    logic [AP_TDATA_W-1:0] data;
    logic                  start;
    logic                  last;
  } beat_t;

  // register slice
  beat_t [SLICE_DEPTH-1:0] slice_r;
  beat_t [SLICE_DEPTH-1:0] slice_nxt;
  logic [SLICE_COUNT_W-1:0] count_r;
  logic [SLICE_COUNT_W-1:0] count_nxt;
  logic [SLICE_COUNT_W-1:0] count_popped;
  logic [AP_TDATA_W-1:0] kept;
  logic ready_r;
  logic port_enabled;
  logic push;
  logic pop;
  beat_t head;
  logic head_valid;

  // framing state
  logic hunt_r;
  logic hunt_nxt;
  logic open_r;
  logic open_nxt;
  logic owed_r;
  logic owed_nxt;
  logic zero_rest_r;
  logic zero_rest_nxt;
  logic open_seen_r;
  logic open_seen_nxt;
  logic foreseen_r;
  logic foreseen_nxt;

  // the data beat and the enable that applies to it
  logic commit_applies;
  logic start_enable;
  logic start_due;
  logic owed_due;
  logic due;
  logic continue_due;
  logic refused;

  // decisions of this cycle
  logic hunt_drop;
  logic hunt_found;
  logic open_error;
  logic settle;
  logic settle_now;
  logic settle_join;
  logic late_start;
  logic continue_serve;
  logic continue_now;
  logic continue_join;
  logic continue_error;
  logic set_hunt;

  // the state seen by the beat of the next cycle
  logic port_enabled_next;
  logic start_serve_next;
  logic continue_serve_next;
  logic continue_need_next;
  logic start_need_next;

  assign port_enabled = i_ap_enable || (i_commit_pending && i_ap_enable_shadow);
  assign o_ap_tready = ready_r && i_rst_n;
  assign push = i_ap_tvalid && o_ap_tready;

  assign head = slice_r[0];
  assign head_valid = count_r != '0;

  always_comb begin
    for (int lane_byte = 0; lane_byte < AP_TKEEP_W; lane_byte++) begin
      kept[8*lane_byte+:8] = i_ap_tkeep[lane_byte] ? i_ap_tdata[8*lane_byte+:8] : 8'd0;
    end
  end

  always_comb begin
    slice_nxt = slice_r;
    if (pop) begin
      slice_nxt[0] = slice_r[1];
    end
    count_popped = count_r - SLICE_COUNT_W'(pop);
    if (push) begin
      slice_nxt[count_popped[0]] = '{data: kept, start: i_ap_tuser[AU_START], last: i_ap_tlast};
    end
    count_nxt = count_popped + SLICE_COUNT_W'(push);
  end

  // enable of the beat, a ppdu start that applies a commit already uses the shadow
  assign commit_applies = i_beat_ppdu && i_commit_pending;
  assign start_enable = commit_applies ? i_ap_enable_shadow : i_ap_enable;
  assign refused = i_beat_valid && !i_accept;

  // a start accepted without its beat leaves that beat owed, until the next start shows up
  assign start_due = i_beat_valid && i_beat_tone && i_beat_start && start_enable;
  assign owed_due = owed_r && !(i_beat_valid && i_beat_start);
  assign due = start_due || owed_due;
  assign continue_due = i_beat_valid && i_beat_tone && !i_beat_start && i_ap_enable && !zero_rest_r;

  // hunt for a start beat, one dropped beat per cycle
  assign hunt_drop = hunt_r && head_valid && !head.start && port_enabled;
  assign hunt_found = hunt_r && head_valid && head.start && port_enabled;

  // tone 0 after an unfinished a priori symbol starts a hunt at once and raises its error when it is accepted
  assign open_error = due && !hunt_r && open_r;
  assign open_seen_nxt = (open_seen_r || (open_error && start_due)) && !(i_accept && i_beat_start);

  // tone 0 settles with the head: a join, an early tlast or a missing start bit
  assign settle = due && head_valid && (hunt_r ? head.start : !open_r);
  assign settle_now = settle && (owed_due || (i_accept && foreseen_r));
  assign settle_join = head.start && !head.last;

  // A start accepted on the readiness of the next tone is a start inside a data symbol in its first cycle. It
  // never takes a head, even one that would fit, so its outcome does not depend on the fill of the slice.
  assign late_start = start_due && i_accept && !(foreseen_r && settle);

  // tones after 0 take the head, except a start beat that belongs to the next symbol
  assign continue_serve = head_valid && !hunt_r && !owed_r;
  assign continue_now = continue_due && i_accept && continue_serve;
  assign continue_join = !head.start && (head.last == i_beat_final);
  assign continue_error = continue_now && !continue_join;

  assign pop = hunt_drop || settle_now || (continue_now && !head.start);

  assign set_hunt = open_error || (settle_now && !settle_join) || (continue_error && !head.start);

  always_comb begin
    hunt_nxt = (hunt_r && !hunt_found) || set_hunt;

    open_nxt = open_r;
    if (hunt_found || open_error) begin
      open_nxt = 1'b0;
    end
    if (settle_now) begin
      open_nxt = settle_join;
    end
    if (continue_now) begin
      open_nxt = continue_join && !i_beat_final;
    end

    owed_nxt = owed_r;
    if (i_beat_valid && i_beat_start) begin
      owed_nxt = 1'b0;
    end
    if (settle_now && owed_due) begin
      owed_nxt = 1'b0;
    end
    if (late_start) begin
      owed_nxt = 1'b1;
    end

    zero_rest_nxt = zero_rest_r;
    if (i_accept && i_beat_tone && i_beat_start) begin
      zero_rest_nxt = 1'b0;
    end
    if ((settle_now && !settle_join) || (continue_error && !(i_beat_final && !head.start))) begin
      zero_rest_nxt = 1'b1;
    end
  end

  assign o_joined = (start_due && foreseen_r && settle && settle_join) ||
      (continue_due && continue_serve && continue_join);
  assign o_bytes = o_joined ? head.data : '0;
  assign o_framing_error = (i_accept && i_beat_start && (open_error || open_seen_r)) || late_start ||
      (settle_now && !settle_join) || continue_error;

  // readiness for the next cycle from the registers after this cycle's write and commit, exact for a refused
  // beat and for the next tone of an open symbol
  assign port_enabled_next = i_ap_enable_next || (i_commit_pending_next && i_ap_enable_shadow_next);
  assign start_serve_next = count_nxt != '0 && (hunt_nxt ? slice_nxt[0].start : !open_nxt);
  assign continue_serve_next = count_nxt != '0 && !hunt_nxt && !owed_nxt;
  assign continue_need_next = i_ap_enable_next && !zero_rest_nxt;

  always_comb begin
    if (refused && i_beat_start) begin
      start_need_next = (i_beat_ppdu && i_commit_pending_next) ? i_ap_enable_shadow_next : i_ap_enable_next;
      o_ready_next = !start_need_next || start_serve_next;
    end else if (refused || i_symbol_open_next) begin
      start_need_next = 1'b0;
      o_ready_next = !i_symbol_open_next || !continue_need_next || continue_serve_next;
    end else begin
      start_need_next = port_enabled_next;
      o_ready_next = !start_need_next || start_serve_next;
    end
  end

  // whether that readiness was decided for a start
  assign foreseen_nxt = refused ? i_beat_start : !i_symbol_open_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      ready_r     <= 1'b0;
      hunt_r      <= 1'b0;
      open_r      <= 1'b0;
      owed_r      <= 1'b0;
      zero_rest_r <= 1'b0;
      open_seen_r <= 1'b0;
      foreseen_r  <= 1'b1;
    end else begin
      count_r     <= count_nxt;
      ready_r     <= count_nxt != SLICE_COUNT_W'(SLICE_DEPTH) && port_enabled_next;
      hunt_r      <= hunt_nxt;
      open_r      <= open_nxt;
      owed_r      <= owed_nxt;
      zero_rest_r <= zero_rest_nxt;
      open_seen_r <= open_seen_nxt;
      foreseen_r  <= foreseen_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    slice_r <= slice_nxt;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_ap_tvalid && !o_ap_tready |=> i_ap_tvalid && $stable(
      {i_ap_tdata, i_ap_tkeep, i_ap_tuser, i_ap_tlast}
  ))
  else $error("hsd_ingress_apriori: a priori beat withdrawn or changed before it was accepted");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ap_tready)
  else $error("hsd_ingress_apriori: ready in reset");

  assert property (disable iff (1'b0) o_ap_tready == (i_rst_n && ready_r))
  else $error("hsd_ingress_apriori: ready is not its flop gated by reset");

  assert property (disable iff (1'b0) i_rst_n && $past(
      i_rst_n
  ) |-> ready_r == (count_r != SLICE_COUNT_W'(SLICE_DEPTH) && port_enabled))
  else $error("hsd_ingress_apriori: ready flop does not follow the slice and the enables of its own cycle");

  assert property (i_ap_enable_next == ((i_accept && commit_applies) ? i_ap_enable_shadow : i_ap_enable))
  else $error("hsd_ingress_apriori: next active enable is not the one the commit rule gives");

  // the pending flag only matters where an enable can be set, so a stand-in with both enables tied low may tie it
  assert property ($past(
      i_rst_n
  ) |-> {i_ap_enable, i_ap_enable_shadow} == $past(
      {i_ap_enable_next, i_ap_enable_shadow_next}
  ))
  else $error("hsd_ingress_apriori: enables differ from their next values of the cycle before");

  assert property ($past(
      i_rst_n
  ) && $past(
      i_ap_enable_next || i_ap_enable_shadow_next
  ) |-> i_commit_pending == $past(
      i_commit_pending_next
  ))
  else $error("hsd_ingress_apriori: pending commit differs from its next value of the cycle before");

  assert property (push |-> count_popped != SLICE_COUNT_W'(SLICE_DEPTH))
  else $error("hsd_ingress_apriori: register slice overflow");

  assert property (count_r <= SLICE_COUNT_W'(SLICE_DEPTH))
  else $error("hsd_ingress_apriori: register slice count %0d", count_r);

  assert property (pop |-> head_valid)
  else $error("hsd_ingress_apriori: pop from an empty slice");

  assert property (head_valid && !pop |=> head_valid && $stable(head))
  else $error("hsd_ingress_apriori: held beat lost or changed at the head");

  assert property (count_r == SLICE_COUNT_W'(SLICE_DEPTH) && !pop |=> $stable(slice_r[1]))
  else $error("hsd_ingress_apriori: skid beat lost behind a held head");

  // the beats that could not be foreseen are starts, a later tone always finds its beat
  assert property (continue_due && i_accept |-> continue_serve)
  else $error("hsd_ingress_apriori: tone after 0 accepted without its a priori beat");

  // only a start inside a data symbol, in its first cycle, is accepted without its a priori beat
  assert property (late_start |-> !foreseen_r)
  else $error("hsd_ingress_apriori: a start that was foreseen was accepted without its a priori beat");

  assert property (late_start |-> $past(i_symbol_open_next) && !$past(i_beat_valid && !i_accept))
  else $error("hsd_ingress_apriori: a start accepted without its beat outside a data symbol");

  assert property (owed_r && i_beat_valid && i_beat_tone && !i_beat_start |-> !i_accept || !i_ap_enable || zero_rest_r)
  else $error("hsd_ingress_apriori: a tone after 0 accepted while a beat is owed");

  assert property (i_beat_valid && i_beat_tone && !i_beat_start && i_ap_enable && !zero_rest_r |-> !hunt_r || owed_r)
  else $error("hsd_ingress_apriori: hunt inside a symbol that still joins");

  assert property (open_seen_r |-> i_beat_valid && i_beat_start)
  else $error("hsd_ingress_apriori: error of a waiting start kept after the start left");

  assert property (hunt_r |-> !open_r)
  else $error("hsd_ingress_apriori: hunt with an open a priori symbol");

  assert property (owed_r |-> !open_r)
  else $error("hsd_ingress_apriori: owed beat with an open a priori symbol");

  assert property ((due || continue_due) |-> port_enabled)
  else $error("hsd_ingress_apriori: a beat needs a priori data while the port is disabled");

  assert property (o_joined && i_accept |-> pop)
  else $error("hsd_ingress_apriori: join without taking the head");

  cover property (o_joined && i_accept && i_beat_start);
  cover property (o_joined && i_accept && i_beat_final);
  cover property (hunt_drop && (start_due || owed_due));
  cover property (hunt_found && start_due && i_accept);
  cover property (open_error);
  cover property (open_seen_r && i_accept && settle_now && !settle_join);
  cover property (late_start);
  cover property (settle_now && owed_due && settle_join);
  cover property (settle_now && !settle_join);
  cover property (continue_now && head.start);
  cover property (continue_error && !head.start && !i_beat_final);
  cover property (continue_error && i_beat_final);
  cover property (refused && !$past(refused) && i_beat_start && start_enable);
  cover property (refused && i_beat_ppdu && !i_commit_pending && i_commit_pending_next && i_ap_enable_shadow_next);
  cover property (owed_r && i_beat_valid && i_beat_tone && !i_beat_start && !i_accept);
  cover property (settle_now && owed_due && !i_accept);
  cover property (count_r == SLICE_COUNT_W'(SLICE_DEPTH));
`endif

endmodule
