module hsd_timing
  import hsd_pkg::*;
#(
    parameter int ROTATE_STAGES = ROTATE_DEPTH,
    parameter int LEVELS = N_LEVEL,
    parameter int LEVEL_STAGES = LEVEL_DEPTH,
    parameter int LLR_STAGES = LLR_DEPTH,
    parameter int FREEZE_STAGES = FREEZE_DELAY,
    parameter int TIMERS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // stall and freeze
    input  logic              i_stall,
    output logic              o_stall_r,
    output logic              o_freeze_ingress,
    output logic              o_freeze_rotate,
    output logic [LEVELS-1:0] o_freeze_tree,
    output logic              o_freeze_llr,
    output logic              o_freeze_egress,

    // tag line
    input  logic      i_tag_valid,
    input  tone_tag_t i_tag,
    output logic      o_tag_valid,
    output tone_tag_t o_tag,

    // deadline timers
    input  logic                  i_symbol_start,
    input  logic [DEADLINE_W-1:0] i_deadline,
    input  logic                  i_symbol_first_out,
    input  logic                  i_symbol_last_out,
    output logic                  o_deadline_miss,
    output logic                  o_timer_overflow
);

  // freeze copies, one register pair per consumer group
  localparam int SEGMENTS = LEVELS + 2;
  localparam int COPY_INGRESS = 0;
  localparam int COPY_ROTATE = 1;
  localparam int COPY_LLR = 2;
  localparam int COPY_EGRESS = 3;
  localparam int COPY_TREE = 4;
  localparam int COPY_TAG = COPY_TREE + LEVELS;
  localparam int COPIES = COPY_TAG + SEGMENTS;
  localparam int SHARED_STAGES = FREEZE_STAGES - 3;

  // timers, sequence numbers must not wrap among the symbols in flight, which the depth bounds
  localparam int SEQUENCE_W = $clog2(LATENCY_MAX) + 2;
  localparam int TIMER_COUNT_W = $clog2(TIMERS + 1);
  localparam int BACKLOG_W = TIMER_COUNT_W + 1;
  localparam int ENDS_W = 2;

  function automatic int segment_stages(input int segment);
    if (segment == 0) return ROTATE_STAGES;
    if (segment == SEGMENTS - 1) return LLR_STAGES;
    return LEVEL_STAGES;
  endfunction

  logic              stall_nxt;
  logic              stall_r;
  logic              shared_freeze;
  logic [COPIES-1:0] freeze_near_nxt;
  logic [COPIES-1:0] freeze_far_nxt;

  // The copies hold equal values, so synthesis would merge them into one
  // register that drives every frozen stage. The attribute keeps them apart.
  (* dont_touch = "true" *)logic [COPIES-1:0] freeze_near_r;
  (* dont_touch = "true" *)logic [COPIES-1:0] freeze_far_r;

  // stall register, the ingress drops data tready on it
  assign stall_nxt = i_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stall_r <= 1'b0;
    else stall_r <= stall_nxt;
  end

  assign o_stall_r = stall_r;

  if (SHARED_STAGES == 0) begin : g_no_shared
    assign shared_freeze = stall_r;
  end else begin : g_shared
    logic [SHARED_STAGES-1:0] chain_nxt;
    logic [SHARED_STAGES-1:0] chain_r;

    always_comb begin
      chain_nxt[0] = stall_r;
      for (int stage = 1; stage < SHARED_STAGES; stage++) chain_nxt[stage] = chain_r[stage-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) chain_r <= '0;
      else chain_r <= chain_nxt;
    end

    assign shared_freeze = chain_r[SHARED_STAGES-1];
  end

  // replicated last two stages
  assign freeze_near_nxt = {COPIES{shared_freeze}};
  assign freeze_far_nxt  = freeze_near_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_near_r <= '0;
      freeze_far_r  <= '0;
    end else begin
      freeze_near_r <= freeze_near_nxt;
      freeze_far_r  <= freeze_far_nxt;
    end
  end

  assign o_freeze_ingress = freeze_far_r[COPY_INGRESS];
  assign o_freeze_rotate = freeze_far_r[COPY_ROTATE];
  assign o_freeze_tree = freeze_far_r[COPY_TREE+:LEVELS];
  assign o_freeze_llr = freeze_far_r[COPY_LLR];
  assign o_freeze_egress = freeze_far_r[COPY_EGRESS];

  // tag line, one segment per unit so each has its own freeze copy
  logic      segment_valid[SEGMENTS+1];
  tone_tag_t segment_tag  [SEGMENTS+1];

  assign segment_valid[0] = i_tag_valid;
  assign segment_tag[0]   = i_tag;

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int STAGES = segment_stages(segment);

    logic                   freeze;
    logic      [STAGES-1:0] valid_nxt;
    logic      [STAGES-1:0] valid_r;
    tone_tag_t [STAGES-1:0] tag_nxt;
    tone_tag_t [STAGES-1:0] tag_r;

    assign freeze = freeze_far_r[COPY_TAG+segment];

    always_comb begin
      valid_nxt[0] = segment_valid[segment];
      tag_nxt[0]   = segment_tag[segment];
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_nxt[stage] = valid_r[stage-1];
        tag_nxt[stage]   = tag_r[stage-1];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) valid_r <= '0;
      else if (!freeze) valid_r <= valid_nxt;
    end

    always_ff @(posedge i_clk) begin
      if (!freeze) tag_r <= tag_nxt;
    end

    assign segment_valid[segment+1] = valid_r[STAGES-1];
    assign segment_tag[segment+1]   = tag_r[STAGES-1];
  end

  assign o_tag_valid = segment_valid[SEGMENTS];
  assign o_tag = segment_tag[SEGMENTS];

  // deadline timers
  logic [   DEADLINE_W-1:0]                 time_nxt;
  logic [   DEADLINE_W-1:0]                 time_r;
  logic                                     start_r;
  logic                                     first_out_r;
  logic                                     last_out_r;
  logic                                     in_symbol_nxt;
  logic                                     in_symbol_r;
  logic [       ENDS_W-1:0]                 ends;
  logic [   SEQUENCE_W-1:0]                 in_sequence_nxt;
  logic [   SEQUENCE_W-1:0]                 in_sequence_r;
  logic [   SEQUENCE_W-1:0]                 out_sequence_nxt;
  logic [   SEQUENCE_W-1:0]                 out_sequence_r;

  logic [       TIMERS-1:0]                 timer_valid_nxt;
  logic [       TIMERS-1:0]                 timer_valid_r;
  logic [       TIMERS-1:0]                 timer_armed_nxt;
  logic [       TIMERS-1:0]                 timer_armed_r;
  logic [       TIMERS-1:0][SEQUENCE_W-1:0] timer_sequence_nxt;
  logic [       TIMERS-1:0][SEQUENCE_W-1:0] timer_sequence_r;
  logic [       TIMERS-1:0][DEADLINE_W-1:0] timer_expiry_nxt;
  logic [       TIMERS-1:0][DEADLINE_W-1:0] timer_expiry_r;
  logic [TIMER_COUNT_W-1:0]                 timer_count_nxt;
  logic [TIMER_COUNT_W-1:0]                 timer_count_r;

  logic [       TIMERS-1:0]                 ending;
  logic [       TIMERS-1:0]                 expired;
  logic [       TIMERS-1:0]                 armed_kept;
  logic [TIMER_COUNT_W-1:0]                 pops;
  logic [TIMER_COUNT_W-1:0]                 count_after_pop;
  logic [    BACKLOG_W-1:0]                 misses;
  logic                                     push;
  logic                                     overflow;
  logic [    BACKLOG_W-1:0]                 backlog_total;
  logic [    BACKLOG_W-1:0]                 backlog_nxt;
  logic [    BACKLOG_W-1:0]                 backlog_r;
  logic                                     deadline_miss_nxt;
  logic                                     deadline_miss_r;
  logic                                     overflow_r;

  assign time_nxt = time_r + 1'b1;

  // output-side events are registered, so expiry is set one cycle late to match
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r     <= 1'b0;
      first_out_r <= 1'b0;
      last_out_r  <= 1'b0;
    end else begin
      start_r     <= i_symbol_start;
      first_out_r <= i_symbol_first_out;
      last_out_r  <= i_symbol_last_out;
    end
  end

  // a symbol cut by a framing error has no tlast, so it ends at the next first beat
  assign ends = ENDS_W'(first_out_r & in_symbol_r) + ENDS_W'(last_out_r);

  always_comb begin
    in_symbol_nxt = in_symbol_r;
    if (last_out_r) in_symbol_nxt = 1'b0;
    else if (first_out_r) in_symbol_nxt = 1'b1;
  end

  assign in_sequence_nxt  = in_sequence_r + SEQUENCE_W'(start_r);
  assign out_sequence_nxt = out_sequence_r + SEQUENCE_W'(ends);

  // the oldest timers whose symbols end this cycle
  always_comb begin
    for (int slot = 0; slot < TIMERS; slot++) begin
      ending[slot] = timer_valid_r[slot] && ((timer_sequence_r[slot] - out_sequence_r) < SEQUENCE_W'(ends));
      expired[slot] = timer_valid_r[slot] && timer_armed_r[slot] && !ending[slot] && (timer_expiry_r[slot] == time_r);
      armed_kept[slot] = timer_armed_r[slot] && !expired[slot];
    end
    pops   = '0;
    misses = '0;
    for (int slot = 0; slot < TIMERS; slot++) begin
      pops   = pops + TIMER_COUNT_W'(ending[slot]);
      misses = misses + BACKLOG_W'(expired[slot]);
    end
  end

  // a deadline of 0 needs no timer
  assign count_after_pop = timer_count_r - pops;
  assign push = start_r && (i_deadline != '0);
  assign overflow = push && (count_after_pop == TIMER_COUNT_W'(TIMERS));

  always_comb begin
    for (int slot = 0; slot < TIMERS; slot++) begin
      timer_valid_nxt[slot]    = 1'b0;
      timer_armed_nxt[slot]    = 1'b0;
      timer_sequence_nxt[slot] = timer_sequence_r[slot];
      timer_expiry_nxt[slot]   = timer_expiry_r[slot];
      for (int source = slot; source < TIMERS; source++) begin
        if (TIMER_COUNT_W'(source - slot) == pops) begin
          timer_valid_nxt[slot]    = timer_valid_r[source];
          timer_armed_nxt[slot]    = armed_kept[source];
          timer_sequence_nxt[slot] = timer_sequence_r[source];
          timer_expiry_nxt[slot]   = timer_expiry_r[source];
        end
      end
      if (push && !overflow && (TIMER_COUNT_W'(slot) == count_after_pop)) begin
        timer_valid_nxt[slot]    = 1'b1;
        timer_armed_nxt[slot]    = 1'b1;
        timer_sequence_nxt[slot] = in_sequence_r;
        timer_expiry_nxt[slot]   = time_r + i_deadline;
      end
    end
  end

  assign timer_count_nxt = count_after_pop + TIMER_COUNT_W'(push && !overflow);

  // misses of one cycle leave one per cycle
  assign backlog_total = backlog_r + misses;
  assign deadline_miss_nxt = backlog_total != '0;
  assign backlog_nxt = backlog_total - BACKLOG_W'(deadline_miss_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r          <= '0;
      in_symbol_r     <= 1'b0;
      in_sequence_r   <= '0;
      out_sequence_r  <= '0;
      timer_valid_r   <= '0;
      timer_armed_r   <= '0;
      timer_count_r   <= '0;
      backlog_r       <= '0;
      deadline_miss_r <= 1'b0;
      overflow_r      <= 1'b0;
    end else begin
      time_r          <= time_nxt;
      in_symbol_r     <= in_symbol_nxt;
      in_sequence_r   <= in_sequence_nxt;
      out_sequence_r  <= out_sequence_nxt;
      timer_valid_r   <= timer_valid_nxt;
      timer_armed_r   <= timer_armed_nxt;
      timer_count_r   <= timer_count_nxt;
      backlog_r       <= backlog_nxt;
      deadline_miss_r <= deadline_miss_nxt;
      overflow_r      <= overflow;
    end
  end

  assign o_deadline_miss  = deadline_miss_r;
  assign o_timer_overflow = overflow_r;

  always_ff @(posedge i_clk) begin
    timer_sequence_r <= timer_sequence_nxt;
    timer_expiry_r   <= timer_expiry_nxt;
  end

`ifndef SYNTHESIS
  logic timers_packed;
  logic ending_prefix;
  logic timers_ordered;

  initial begin
    assert (FREEZE_STAGES >= 3)
    else $fatal(1, "freeze needs the stall register and two replicated stages");
    assert (ROTATE_STAGES >= 1 && LEVEL_STAGES >= 1 && LLR_STAGES >= 1)
    else $fatal(1, "every tag segment needs a stage");
  end

  always_comb begin
    timers_packed  = 1'b1;
    ending_prefix  = 1'b1;
    timers_ordered = 1'b1;
    for (int slot = 0; slot < TIMERS; slot++) begin
      if (timer_valid_r[slot] != (TIMER_COUNT_W'(slot) < timer_count_r)) timers_packed = 1'b0;
    end
    for (int slot = 1; slot < TIMERS; slot++) begin
      if (ending[slot] && !ending[slot-1]) ending_prefix = 1'b0;
      if (timer_valid_r[slot] &&
          (timer_sequence_r[slot] - out_sequence_r) <= (timer_sequence_r[slot-1] - out_sequence_r))
        timers_ordered = 1'b0;
    end
  end

  property p_stall_register;
    @(posedge i_clk) $past(
        i_rst_n
    ) && i_rst_n |-> o_stall_r == $past(
        i_stall
    );
  endproperty
  a_stall_register :
  assert property (p_stall_register);

  property p_freeze_delay;
    @(posedge i_clk) i_rst_n [* FREEZE_STAGES + 1] |-> o_freeze_rotate == $past(
        i_stall, FREEZE_STAGES
    );
  endproperty
  a_freeze_delay :
  assert property (p_freeze_delay);

  property p_freeze_copies_agree;
    @(posedge i_clk) disable iff (!i_rst_n) freeze_far_r == {COPIES{freeze_far_r[COPY_INGRESS]}};
  endproperty
  a_freeze_copies_agree :
  assert property (p_freeze_copies_agree);

  property p_timers_packed;
    @(posedge i_clk) disable iff (!i_rst_n) timers_packed && timer_count_r <= TIMER_COUNT_W'(TIMERS);
  endproperty
  a_timers_packed :
  assert property (p_timers_packed);

  property p_timers_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) ending_prefix && timers_ordered && pops <= TIMER_COUNT_W'(ends);
  endproperty
  a_timers_in_order :
  assert property (p_timers_in_order);

  property p_backlog_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) backlog_r < BACKLOG_W'(TIMERS);
  endproperty
  a_backlog_bounded :
  assert property (p_backlog_bounded);

  property p_known_outputs;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {o_stall_r, o_freeze_rotate, o_tag_valid, o_deadline_miss, o_timer_overflow}
    );
  endproperty
  a_known_outputs :
  assert property (p_known_outputs);
`endif

endmodule
