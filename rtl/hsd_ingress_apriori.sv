module hsd_ingress_apriori
  import hsd_pkg::*;
  import hsd_ingress_pkg::*;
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

    // output stall now and in the cycle before
    input logic i_stall,
    input logic i_stall_r,

    // registers, now and after this cycle's write and commit
    input logic                 i_ap_enable,
    input logic                 i_ap_enable_shadow,
    input logic                 i_commit_pending,
    input logic                 i_ap_enable_next,
    input logic                 i_ap_enable_shadow_next,
    input logic                 i_commit_pending_next,
    input logic [AP_WAIT_W-1:0] i_ap_wait,
    input logic [AP_WAIT_W-1:0] i_ap_wait_shadow,

    // a completed AP_ARM write
    input logic i_arm,

    // data head
    input logic    i_head_valid,
    input logic    i_head_start,
    input logic    i_head_ppdu,
    input logic    i_head_cut,
    input logic    i_head_last,
    input ap_tag_t i_head_tag,

    // tone taken at the data port in this cycle, the next head when the head leaves
    input logic    i_beat_accept,
    input logic    i_beat_start,
    input logic    i_beat_ppdu,
    input logic    i_beat_cut,
    input ap_tag_t i_beat_tag,

    // the head of the next cycle is decided in that cycle, or there is none
    output logic o_ready_next,

    // the head leaves, with its a priori bytes
    output logic                  o_leave,
    output logic [AP_TDATA_W-1:0] o_bytes,
    output logic                  o_framing_error,
    output logic                  o_time_out,
    output logic                  o_flushing
);

  localparam int SLICE_DEPTH = 2;
  localparam int SLICE_COUNT_W = $clog2(SLICE_DEPTH + 1);

  // wait count, AP_WAIT n sets a limit of 2^(n + 9) cycles
  localparam int WAIT_COUNT_W = 24;
  localparam int WAIT_SHIFT = 9;

  typedef struct packed {
    logic [AP_TDATA_W-1:0] data;
    ap_tag_t               tag;
    logic                  last;
  } entry_t;

  // register slice, and the last beat that left it
  entry_t [SLICE_DEPTH-1:0] slice_r;
  entry_t [SLICE_DEPTH-1:0] slice_nxt;
  logic [SLICE_COUNT_W-1:0] count_r;
  logic [SLICE_COUNT_W-1:0] count_nxt;
  logic [SLICE_COUNT_W-1:0] count_popped;
  logic [SLICE_COUNT_W-1:0] count_kept;
  logic [SLICE_COUNT_W-1:0] popped;
  logic [SLICE_DEPTH-1:0] entry_valid;
  logic [AP_TDATA_W-1:0] kept;
  logic left_valid_r;
  ap_tag_t left_tag_r;
  logic left_last_r;
  logic ready_r;
  logic push;
  logic enter;

  // order of both entries and the last beat out against the head and the current ppdu, the last beat out
  // taking part only by its order within the head's ppdu
  ap_tag_t [SLICE_DEPTH:0] compare_tag;
  logic [SLICE_DEPTH:0] below_in_ppdu;
  // verilator lint_off UNUSEDSIGNAL
  logic [SLICE_DEPTH:0] below;
  logic [SLICE_DEPTH:0] equal;
  logic [SLICE_DEPTH:0] earlier;
  logic [SLICE_DEPTH:0] current;
  // verilator lint_on UNUSEDSIGNAL
  logic [SLICE_DEPTH-1:0] old;
  logic [PPDU_NUM_W-1:0] current_ppdu;
  logic flushed_ppdu;
  logic flushing;

  // the head of the next cycle and the slice it will see
  localparam int NEXT_SOURCES = 4;
  localparam int NEXT_SOURCE_W = 2;
  localparam logic [NEXT_SOURCE_W-1:0] NEXT_FIRST = 2'd0;
  localparam logic [NEXT_SOURCE_W-1:0] NEXT_SECOND = 2'd1;
  localparam logic [NEXT_SOURCE_W-1:0] NEXT_PORT = 2'd2;
  localparam logic [NEXT_SOURCE_W-1:0] NEXT_LEFT = 2'd3;

  ap_tag_t [NEXT_SOURCES-1:0] next_tag;
  logic [NEXT_SOURCES-1:0] next_last;
  logic [NEXT_SOURCES-1:0] head_below;
  logic [NEXT_SOURCES-1:0] head_below_in_ppdu;
  logic [NEXT_SOURCES-1:0] head_earlier;
  logic [NEXT_SOURCES-1:0] head_current;
  logic [NEXT_SOURCES-1:0] head_old_next;
  logic [NEXT_SOURCES-1:0] beat_below;
  logic [NEXT_SOURCES-1:0] beat_below_in_ppdu;
  logic [NEXT_SOURCES-1:0] beat_earlier;
  logic [NEXT_SOURCES-1:0] beat_current;
  logic [NEXT_SOURCES-1:0][PPDU_NUM_W-1:0] beat_ahead_of_head;
  logic [NEXT_SOURCES-1:0] beat_earlier_other;
  // the next head is never joined in this cycle, so only the order of the next slice against it counts
  // verilator lint_off UNUSEDSIGNAL
  logic [NEXT_SOURCES-1:0] head_equal;
  logic [NEXT_SOURCES-1:0] beat_equal;
  // verilator lint_on UNUSEDSIGNAL
  logic [NEXT_SOURCES-1:0] beat_current_other;
  logic [NEXT_SOURCES-1:0] beat_old_next;
  logic [NEXT_SOURCES-1:0] next_below;
  logic [NEXT_SOURCES-1:0] next_below_in_ppdu;
  logic [NEXT_SOURCES-1:0] next_old;
  logic [SLICE_COUNT_W-1:0] remaining;
  logic [SLICE_DEPTH-1:0] next_entry_valid;
  logic [SLICE_DEPTH-1:0][NEXT_SOURCE_W-1:0] next_source;
  logic next_left_valid;
  logic [NEXT_SOURCE_W-1:0] next_left_source;
  logic [SLICE_DEPTH-1:0] next_drop;
  logic next_stay;
  logic next_ended;
  logic next_valid;
  logic next_is_head;
  logic need_next;
  logic current_moves;
  logic [PPDU_NUM_W-1:0] current_next;
  logic flushed_ppdu_next;

  // decisions of this cycle
  logic enable;
  logic need;
  logic [SLICE_DEPTH-1:0] drop;
  logic stay_valid;
  logic stay_equal;
  logic stay_second;
  logic ended_below;
  logic slice_decides;
  logic decided;
  logic leave;
  logic joined;
  logic zero_bytes;
  logic event_done_r;
  logic event_done_nxt;

  // wait limit
  logic [WAIT_COUNT_W-1:0] wait_count_r;
  logic [WAIT_COUNT_W-1:0] wait_count_nxt;
  logic [WAIT_COUNT_W-1:0] wait_active_bound;
  logic [WAIT_COUNT_W-1:0] wait_shadow_bound;
  logic wait_active_reached;
  logic wait_shadow_reached;
  logic wait_reached;
  logic wait_step;
  logic time_out;

  assign o_ap_tready = ready_r && i_rst_n;
  assign push = i_ap_tvalid && o_ap_tready;

  // beats taken while the port flushes never enter the slice
  assign enter = push && !flushing;

  assign entry_valid[0] = count_r != '0;
  assign entry_valid[1] = count_r == SLICE_COUNT_W'(SLICE_DEPTH);

  always_comb begin
    for (int lane_byte = 0; lane_byte < AP_TKEEP_W; lane_byte++) begin
      kept[8*lane_byte+:8] = i_ap_tkeep[lane_byte] ? i_ap_tdata[8*lane_byte+:8] : 8'd0;
    end
  end

  hsd_ingress_pairing u_pairing (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_ap_enable            (i_ap_enable),
      .i_ap_enable_shadow     (i_ap_enable_shadow),
      .i_commit_pending       (i_commit_pending),
      .i_ap_enable_next       (i_ap_enable_next),
      .i_ap_enable_shadow_next(i_ap_enable_shadow_next),
      .i_commit_pending_next  (i_commit_pending_next),
      .i_ap_tvalid            (i_ap_tvalid),
      .i_time_out             (time_out),
      .i_arm                  (i_arm),
      .o_flushing             (flushing),
      .o_flushed_ppdu         (flushed_ppdu),
      .i_head_valid           (i_head_valid),
      .i_head_start           (i_head_start),
      .i_head_ppdu            (i_head_ppdu),
      .i_head_cut             (i_head_cut),
      .i_head_last            (i_head_last),
      .i_head_ppdu_number     (i_head_tag.ppdu),
      .i_head_symbol_number   (i_head_tag.symbol),
      .i_leave                (leave),
      .i_next_valid           (next_valid),
      .i_next_is_head         (next_is_head),
      .i_next_start           (next_is_head ? i_head_start : i_beat_start),
      .i_next_ppdu            (next_is_head ? i_head_ppdu : i_beat_ppdu),
      .i_next_cut             (next_is_head ? i_head_cut : i_beat_cut),
      .o_current              (current_ppdu),
      .o_current_next         (current_next),
      .o_enable               (enable),
      .o_need                 (need),
      .o_need_next            (need_next),
      .o_flushed_ppdu_next    (flushed_ppdu_next)
  );

  // both entries and the last beat out are compared at once, each straight from registers
  always_comb begin
    for (int index = 0; index < SLICE_DEPTH; index++) begin
      compare_tag[index] = slice_r[index].tag;
    end
    compare_tag[SLICE_DEPTH] = left_tag_r;
  end

  for (genvar source = 0; source <= SLICE_DEPTH; source++) begin : g_compare
    hsd_ingress_tag_compare u_compare (
        .i_tag          (compare_tag[source]),
        .i_head         (i_head_tag),
        .i_current      (current_ppdu),
        .o_below        (below[source]),
        .o_equal        (equal[source]),
        .o_below_in_ppdu(below_in_ppdu[source]),
        .o_earlier      (earlier[source]),
        .o_current      (current[source])
    );
  end

  // The head of the next cycle is the head when it stays, or else the beat taken at the port. Both are compared
  // with every place an entry of the next slice can come from, so the readiness selects single bits.
  always_comb begin
    next_tag[NEXT_FIRST] = slice_r[0].tag;
    next_tag[NEXT_SECOND] = slice_r[1].tag;
    next_tag[NEXT_PORT] = ap_tag_t'(i_ap_tuser);
    next_tag[NEXT_LEFT] = left_tag_r;
    next_last = {left_last_r, i_ap_tlast, slice_r[1].last, slice_r[0].last};
  end

  for (genvar source = 0; source < NEXT_SOURCES; source++) begin : g_next_compare
    hsd_ingress_tag_compare u_head_compare (
        .i_tag          (next_tag[source]),
        .i_head         (i_head_tag),
        .i_current      (current_ppdu),
        .o_below        (head_below[source]),
        .o_equal        (head_equal[source]),
        .o_below_in_ppdu(head_below_in_ppdu[source]),
        .o_earlier      (head_earlier[source]),
        .o_current      (head_current[source])
    );

    hsd_ingress_tag_compare u_beat_compare (
        .i_tag          (next_tag[source]),
        .i_head         (i_beat_tag),
        .i_current      (current_ppdu),
        .o_below        (beat_below[source]),
        .o_equal        (beat_equal[source]),
        .o_below_in_ppdu(beat_below_in_ppdu[source]),
        .o_earlier      (beat_earlier[source]),
        .o_current      (beat_current[source])
    );

    // the ppdu field against that of a start that leaves now, which becomes the current ppdu
    assign beat_ahead_of_head[source] = next_tag[source].ppdu - i_head_tag.ppdu;
    assign beat_earlier_other[source] = beat_ahead_of_head[source][PPDU_NUM_W-1];
    assign beat_current_other[source] = beat_ahead_of_head[source] == '0;

    // a head that stays keeps the current ppdu, a start that leaves makes its own ppdu current
    assign head_old_next[source] = head_earlier[source] || (flushed_ppdu_next && head_current[source]);
    assign beat_old_next[source] = current_moves ? beat_earlier_other[source] ||
        (flushed_ppdu_next && beat_current_other[source]) : beat_earlier[source] ||
        (flushed_ppdu_next && beat_current[source]);
  end

  assign current_moves = leave && i_head_start;
  assign next_is_head = i_head_valid && !leave;
  assign next_valid = next_is_head || i_beat_accept;

  // where the entries of the next slice and the last beat out after this cycle come from
  always_comb begin
    remaining = count_r - popped;
    next_entry_valid = '0;
    next_source[0] = NEXT_PORT;
    next_source[1] = NEXT_PORT;
    if (remaining == '0) begin
      next_entry_valid[0] = enter;
    end else begin
      next_entry_valid[0] = 1'b1;
      next_source[0] = popped == '0 ? NEXT_FIRST : NEXT_SECOND;
      next_entry_valid[1] = remaining == SLICE_COUNT_W'(SLICE_DEPTH) || enter;
      next_source[1] = remaining == SLICE_COUNT_W'(SLICE_DEPTH) ? NEXT_SECOND : NEXT_PORT;
    end
    if (popped == SLICE_COUNT_W'(SLICE_DEPTH)) begin
      next_left_valid  = 1'b1;
      next_left_source = NEXT_SECOND;
    end else if (popped != '0) begin
      next_left_valid  = 1'b1;
      next_left_source = NEXT_FIRST;
    end else begin
      next_left_valid  = left_valid_r;
      next_left_source = NEXT_LEFT;
    end
  end

  // the decision of the next cycle for the next head, by the rules of this one
  always_comb begin
    next_below = next_is_head ? head_below : beat_below;
    next_below_in_ppdu = next_is_head ? head_below_in_ppdu : beat_below_in_ppdu;
    next_old = next_is_head ? head_old_next : beat_old_next;
    next_drop[0] = next_entry_valid[0] && (next_old[next_source[0]] || (need_next && next_below[next_source[0]]));
    next_drop[1] = next_entry_valid[1] && next_drop[0] &&
        (next_old[next_source[1]] || (need_next && next_below[next_source[1]]));
    next_stay = next_drop[0] ? next_entry_valid[1] && !next_drop[1] : next_entry_valid[0];
    if (next_drop[1]) begin
      next_ended = next_last[next_source[1]] && next_below_in_ppdu[next_source[1]];
    end else if (next_drop[0]) begin
      next_ended = next_last[next_source[0]] && next_below_in_ppdu[next_source[0]];
    end else begin
      next_ended = next_left_valid && next_last[next_left_source] && next_below_in_ppdu[next_left_source];
    end
  end

  // a time-out leaves its head in place with no need for a beat
  assign o_ready_next = !need_next || next_stay || next_ended || time_out;

  // while the current ppdu is flushed, entries of that ppdu are dropped like those of an earlier one
  for (genvar index = 0; index < SLICE_DEPTH; index++) begin : g_old
    assign old[index] = earlier[index] || (flushed_ppdu && current[index]);
  end

  // drops run from the first entry, the second only behind a dropped first
  assign drop[0] = entry_valid[0] && (old[0] || (need && below[0]));
  assign drop[1] = entry_valid[1] && drop[0] && (old[1] || (need && below[1]));

  // the first entry that stays is at or above the head
  assign stay_second = drop[0];
  assign stay_valid = drop[0] ? entry_valid[1] && !drop[1] : entry_valid[0];
  assign stay_equal = stay_second ? equal[1] : equal[0];

  // with no entry left, the last beat out after this cycle's drops decides a head above it in its ppdu
  always_comb begin
    if (drop[1]) begin
      ended_below = slice_r[1].last && below_in_ppdu[1];
    end else if (drop[0]) begin
      ended_below = slice_r[0].last && below_in_ppdu[0];
    end else begin
      ended_below = left_valid_r && left_last_r && below_in_ppdu[SLICE_DEPTH];
    end
  end

  assign slice_decides = stay_valid || ended_below;
  assign decided = i_head_valid && (!need || slice_decides);
  assign leave = decided && !i_stall_r;

  assign joined = leave && need && stay_valid && stay_equal;
  assign zero_bytes = leave && enable && !joined;
  assign popped = SLICE_COUNT_W'(drop[0]) + SLICE_COUNT_W'(drop[1]) + SLICE_COUNT_W'(joined);

  // one event a data symbol, at its first tone that leaves with zero bytes
  assign o_framing_error = zero_bytes && (i_head_start || !event_done_r);
  assign event_done_nxt = leave ? (event_done_r && !i_head_start) || o_framing_error : event_done_r;

  assign o_leave = leave;
  assign o_bytes = !joined ? '0 : stay_second ? slice_r[1].data : slice_r[0].data;

  always_comb begin
    slice_nxt = slice_r;
    if (popped != '0) begin
      slice_nxt[0] = slice_r[1];
    end
    count_popped = count_r - popped;
    if (enter) begin
      slice_nxt[count_popped[0]] = '{data: kept, tag: ap_tag_t'(i_ap_tuser), last: i_ap_tlast};
    end
    count_kept = count_popped + SLICE_COUNT_W'(enter);
  end

  // a time-out empties the slice, the beat taken in its cycle included
  assign count_nxt = time_out ? '0 : count_kept;

  // The count steps in every cycle in which the head needs a beat and is not decided. The limit compare takes
  // registers only. A step from the top value counts as reaching 2^24, so AP_WAIT 15 times out although the count
  // stays at its top.
  function automatic logic [WAIT_COUNT_W-1:0] wait_bound(input logic [AP_WAIT_W-1:0] wait_code);
    return WAIT_COUNT_W'((WAIT_COUNT_W + 1)'(1) << (int'(wait_code) + WAIT_SHIFT)) - 1'b1;
  endfunction

  assign wait_active_bound = wait_bound(i_ap_wait);
  assign wait_shadow_bound = wait_bound(i_ap_wait_shadow);
  assign wait_active_reached = i_ap_wait != '0 && wait_count_r >= wait_active_bound;
  assign wait_shadow_reached = i_ap_wait_shadow != '0 && wait_count_r >= wait_shadow_bound;
  assign wait_reached = (i_head_ppdu && i_commit_pending) ? wait_shadow_reached : wait_active_reached;
  assign wait_step = need && !slice_decides;
  assign time_out = wait_step && wait_reached;
  assign o_time_out = time_out;

  always_comb begin
    wait_count_nxt = wait_count_r;
    if (leave) begin
      wait_count_nxt = '0;
    end else if (wait_step && wait_count_r != '1) begin
      wait_count_nxt = wait_count_r + 1'b1;
    end
  end

  assign o_flushing = flushing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      left_valid_r <= 1'b0;
      ready_r      <= 1'b1;
      event_done_r <= 1'b0;
      wait_count_r <= '0;
    end else begin
      count_r      <= count_nxt;
      left_valid_r <= left_valid_r || popped != '0;
      ready_r      <= count_nxt != SLICE_COUNT_W'(SLICE_DEPTH) && !i_stall;
      event_done_r <= event_done_nxt;
      wait_count_r <= wait_count_nxt;
    end
  end

  // the tag and tlast of the last beat out count only once a beat has left
  always_ff @(posedge i_clk) begin
    slice_r <= slice_nxt;
    if (popped == SLICE_COUNT_W'(SLICE_DEPTH)) begin
      left_tag_r  <= slice_r[1].tag;
      left_last_r <= slice_r[1].last;
    end else if (popped != '0) begin
      left_tag_r  <= slice_r[0].tag;
      left_last_r <= slice_r[0].last;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // plain tag order, a second form of the compare unit, with the order taken from the tag's side
  function automatic logic tag_below(input ap_tag_t tag, input ap_tag_t bound);
    logic [PPDU_NUM_W-1:0] ahead;
    ahead = tag.ppdu - bound.ppdu;
    if (ahead != '0) begin
      return ahead >= PPDU_NUM_W'(8);
    end
    return {tag.symbol, tag.tone} < {bound.symbol, bound.tone};
  endfunction

  function automatic logic entry_old(input logic [PPDU_NUM_W-1:0] ppdu, input logic [PPDU_NUM_W-1:0] bound,
                                     input logic flushed);
    logic [PPDU_NUM_W-1:0] ahead;
    ahead = ppdu - bound;
    return ahead >= PPDU_NUM_W'(8) || (flushed && ahead == '0);
  endfunction

  int events_in_symbol;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_in_symbol <= 0;
    end else if (leave && i_head_start) begin
      events_in_symbol <= int'(o_framing_error);
    end else begin
      events_in_symbol <= events_in_symbol + int'(o_framing_error);
    end
  end

  // handshake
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
  ) |-> ready_r == ($past(
      count_nxt
  ) != SLICE_COUNT_W'(SLICE_DEPTH) && !$past(
      i_stall
  )))
  else $error("hsd_ingress_apriori: ready flop does not hold the decision of the cycle before");

  assert property (i_stall_r |-> !o_ap_tready)
  else $error("hsd_ingress_apriori: ready in the cycle after a stall");

  // slice: no beat lost or duplicated, in order
  assert property (push |-> count_popped != SLICE_COUNT_W'(SLICE_DEPTH))
  else $error("hsd_ingress_apriori: register slice overflow");

  assert property (count_r <= SLICE_COUNT_W'(SLICE_DEPTH))
  else $error("hsd_ingress_apriori: register slice count %0d", count_r);

  assert property (popped <= count_r)
  else $error("hsd_ingress_apriori: %0d beats left a slice of %0d", popped, count_r);

  assert property (entry_valid[0] && popped == '0 && !time_out |=> entry_valid[0] && $stable(slice_r[0]))
  else $error("hsd_ingress_apriori: held beat lost or changed at the head");

  assert property (entry_valid[1] && popped == SLICE_COUNT_W'(1) && !time_out |=> entry_valid[0] && slice_r[0] == $past(
      slice_r[1]
  ))
  else $error("hsd_ingress_apriori: second beat did not move up when the first left");

  assert property (entry_valid[1] && popped == '0 |=> $stable(slice_r[1]))
  else $error("hsd_ingress_apriori: skid beat lost behind a held head");

  assert property (enter && !time_out |=> count_r != '0 && slice_r[count_r-1'b1].tag == $past(ap_tag_t'(i_ap_tuser)))
  else $error("hsd_ingress_apriori: beat taken at the port is not the last entry");

  // compare units against whole tags
  for (genvar source = 0; source < SLICE_DEPTH; source++) begin : g_order_check
    assert property (entry_valid[source] && i_head_valid |-> below[source] == tag_below(
        slice_r[source].tag, i_head_tag
    ) && equal[source] == (slice_r[source].tag == i_head_tag))
    else
      $error(
          "hsd_ingress_apriori: entry %0d tag %h ordered wrongly against %h", source, slice_r[source].tag, i_head_tag
      );

    assert property (entry_valid[source] |-> old[source] == entry_old(
        slice_r[source].tag.ppdu, current_ppdu, flushed_ppdu
    ))
    else $error("hsd_ingress_apriori: entry %0d tag %h old flag wrong", source, slice_r[source].tag);
  end

  assert property (left_valid_r && i_head_valid |-> below_in_ppdu[SLICE_DEPTH] == (left_tag_r.ppdu == i_head_tag.ppdu &&
                                                                                  tag_below(
      left_tag_r, i_head_tag
  )))
  else $error("hsd_ingress_apriori: tag %h of the last beat out ordered wrongly", left_tag_r);

  // the readiness of the next head: the head of the next cycle is decided in it, with the foreseen ppdu and need
  assert property ($past(i_rst_n) && $past(o_ready_next) |-> !i_head_valid || decided)
  else $error("hsd_ingress_apriori: head %h undecided in the cycle its readiness foresaw", i_head_tag);

  assert property ($past(i_rst_n) && $past(!o_ready_next) |-> i_head_valid && !decided)
  else $error("hsd_ingress_apriori: head %h decided in a cycle its readiness ruled out", i_head_tag);

  assert property ($past(
      i_rst_n
  ) |-> current_ppdu == $past(
      current_next
  ) && flushed_ppdu == ($past(
      flushed_ppdu_next
  ) || $past(
      time_out
  )))
  else $error("hsd_ingress_apriori: current ppdu or its flushed flag differs from the one foreseen");

  for (genvar source = 0; source < NEXT_SOURCES; source++) begin : g_next_check
    assert property (!$isunknown(
        next_tag[source].ppdu
    ) |-> beat_old_next[source] == entry_old(
        next_tag[source].ppdu, current_next, flushed_ppdu_next
    ))
    else $error("hsd_ingress_apriori: next old flag of source %0d wrong", source);
  end

  // decisions
  assert property (joined |-> (stay_second ? slice_r[1].tag : slice_r[0].tag) == i_head_tag)
  else $error("hsd_ingress_apriori: join of an entry with a tag other than head %h", i_head_tag);

  assert property (leave |-> i_head_valid && !i_stall_r)
  else $error("hsd_ingress_apriori: head left in the cycle after a stall or without a head");

  assert property (leave && need |-> stay_valid ? !tag_below(
      stay_second ? slice_r[1].tag : slice_r[0].tag, i_head_tag
  ) : ended_below)
  else $error("hsd_ingress_apriori: head %h left without a slice that decides it", i_head_tag);

  assert property (i_head_valid && need && entry_valid[0] && !old[0] && !below[0] |-> !drop[0])
  else $error("hsd_ingress_apriori: entry at or above the head dropped");

  assert property (drop[0] |-> old[0] || (need && below[0]))
  else $error("hsd_ingress_apriori: first entry dropped, neither old nor below the head");

  assert property (drop[1] |-> drop[0] && (old[1] || (need && below[1])))
  else $error("hsd_ingress_apriori: second entry dropped out of order");

  assert property (entry_valid[0] && (old[0] || (need && below[0])) |-> drop[0])
  else $error("hsd_ingress_apriori: first entry kept though old or below the head");

  assert property (events_in_symbol + int'(o_framing_error && !(leave && i_head_start)) <= 1)
  else $error("hsd_ingress_apriori: second a priori event in one data symbol");

  assert property (o_framing_error |-> leave && enable)
  else $error("hsd_ingress_apriori: a priori event without a leaving head whose enable is set");

  // flushing, wait count and time-out
  assert property (flushing |-> count_r == '0)
  else $error("hsd_ingress_apriori: beats in the slice while the port flushes");

  assert property (flushing && push |=> count_r == '0)
  else $error("hsd_ingress_apriori: a beat taken while flushing entered the slice");

  assert property (flushing && leave |-> !joined)
  else $error("hsd_ingress_apriori: a head joined while the port flushes");

  assert property (leave |=> wait_count_r == '0)
  else $error("hsd_ingress_apriori: wait count kept across a head that left");

  assert property (!leave && wait_step && wait_count_r != '1 |=> wait_count_r == $past(wait_count_r) + 1'b1)
  else $error("hsd_ingress_apriori: wait count did not step");

  assert property (!leave && !wait_step |=> $stable(wait_count_r))
  else $error("hsd_ingress_apriori: wait count moved without a waiting head");

  assert property (time_out |-> i_head_valid && need && !decided)
  else $error("hsd_ingress_apriori: time-out without a waiting head that needs a beat");

  assert property (time_out |=> flushing && count_r == '0 && !need)
  else $error("hsd_ingress_apriori: time-out did not leave the port flushing with an empty slice");

  logic [AP_WAIT_W-1:0] wait_selected;

  assign wait_selected = (i_head_ppdu && i_commit_pending) ? i_ap_wait_shadow : i_ap_wait;

  function automatic logic limit_reached(input logic [WAIT_COUNT_W-1:0] count, input logic [AP_WAIT_W-1:0] code);
    return code != '0 && longint'(count) + 1 >= (longint'(1) << (int'(code) + 9));
  endfunction

  assert property (time_out |-> limit_reached(wait_count_r, wait_selected))
  else $error("hsd_ingress_apriori: time-out at wait count %0d, below the limit", wait_count_r);

  assert property (wait_step && limit_reached(wait_count_r, wait_selected) |-> time_out)
  else $error("hsd_ingress_apriori: wait count %0d reached the limit without a time-out", wait_count_r);

  assert property (wait_selected == '0 |-> !time_out)
  else $error("hsd_ingress_apriori: time-out without a wait limit");

  cover property (time_out && i_head_start && !i_head_ppdu);
  cover property (time_out && i_head_ppdu && i_commit_pending);
  cover property (time_out && i_head_ppdu && !i_commit_pending);
  cover property (time_out && !i_head_start);
  cover property (time_out && count_kept != '0);
  cover property (time_out && enter);
  cover property (time_out && popped != '0);
  cover property (wait_step && stay_valid == 1'b0 && entry_valid[0]);
  cover property (wait_step && flushed_ppdu);
  cover property (popped != '0 && !joined && flushed_ppdu && current[0] && !earlier[0]);
  cover property (wait_step && wait_selected == '0);
  cover property (flushing && push);
  cover property (flushing && i_arm && push);
  cover property (flushing && o_framing_error);
  cover property (!flushing && zero_bytes && !need && o_framing_error);

  // decision rows
  cover property (joined && !i_head_start);
  cover property (joined && i_head_start && !i_head_ppdu);
  cover property (joined && i_head_ppdu);
  cover property (joined && stay_second);
  cover property (joined && stay_second && old[0]);
  cover property (zero_bytes && need && stay_valid && !i_head_start);
  cover property (zero_bytes && need && stay_valid && i_head_start);
  cover property (zero_bytes && need && stay_valid && stay_second);
  cover property (zero_bytes && need && !stay_valid && drop[0]);
  cover property (zero_bytes && need && !entry_valid[0] && !i_head_start);
  cover property (zero_bytes && need && !entry_valid[0] && i_head_start);
  cover property (zero_bytes && !need && i_head_start);
  cover property (zero_bytes && !need && !i_head_start);
  cover property (zero_bytes && !o_framing_error);
  cover property (drop[0] && drop[1]);
  cover property (drop[0] && drop[1] && need && !slice_decides);
  cover property (decided && i_stall_r && need);
  cover property (decided && i_stall_r && drop[0]);
  cover property (i_head_valid && need && !entry_valid[0] && !ended_below);

  // drops of both kinds, and of an old head while no head needs a beat
  cover property (drop[0] && old[0] && !need);
  cover property (drop[0] && old[0] && !i_head_valid);
  cover property (drop[0] && !old[0]);
  cover property (drop[1] && !old[1]);

  // commits applied by a ppdu start
  cover property (joined && i_head_ppdu && i_commit_pending && !i_ap_enable);
  cover property (leave && i_head_ppdu && i_commit_pending && i_ap_enable && !i_ap_enable_shadow);
  cover property (count_r == SLICE_COUNT_W'(SLICE_DEPTH));
  assert property (popped == SLICE_COUNT_W'(2) |-> !push)
  else $error("hsd_ingress_apriori: beat taken while full");
`endif

endmodule
