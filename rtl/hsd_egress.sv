module hsd_egress
  import hsd_pkg::*;
#(
    parameter int SLOTS = EGRESS_FIFO_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // last pipeline stage
    input logic      i_freeze,
    input logic      i_valid,
    input llr_beat_t i_beat,
    // only compared with i_valid by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      i_tag_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input tone_tag_t i_tag,

    // llr port
    output logic                   o_llr_tvalid,
    input  logic                   i_llr_tready,
    output logic [LLR_TDATA_W-1:0] o_llr_tdata,
    output logic [LLR_TKEEP_W-1:0] o_llr_tkeep,
    output logic [LLR_TUSER_W-1:0] o_llr_tuser,
    output logic                   o_llr_tlast,

    // events
    output logic o_stall,
    output logic o_tone_out,
    output logic o_saturation,
    output logic o_clip,
    output logic o_ppdu_tone_out,
    output logic o_symbol_first_out,
    output logic o_symbol_last_out
);

  localparam int POINTER_W = $clog2(SLOTS);

  typedef struct packed {
    logic                   first;
    logic                   last;
    logic                   overflow;
    logic                   clipped;
    logic [LLR_TUSER_W-1:0] user;
    logic [LLR_TKEEP_W-1:0] keep;
    logic [LLR_TDATA_W-1:0] data;
  } slot_t;

  function automatic logic [POINTER_W-1:0] next_pointer(input logic [POINTER_W-1:0] pointer);
    return (pointer == POINTER_W'(SLOTS - 1)) ? '0 : pointer + 1'b1;
  endfunction

  slot_t                 incoming;
  logic                  push;
  logic                  pop;
  logic  [    SLOTS-1:0] slot_valid_nxt;
  logic  [    SLOTS-1:0] slot_valid_r;
  slot_t [    SLOTS-1:0] slot_r;
  logic  [POINTER_W-1:0] write_pointer_nxt;
  logic  [POINTER_W-1:0] write_pointer_r;
  logic  [POINTER_W-1:0] read_pointer_nxt;
  logic  [POINTER_W-1:0] read_pointer_r;
  logic                  head_valid;
  slot_t                 head;
  logic                  tvalid_nxt;
  logic                  tvalid_r;
  slot_t                 out_r;
  logic                  accepted;

  // lane packing, bytes of invalid lanes and unkept bytes go out as zero
  always_comb begin
    incoming = '0;
    for (int lane = 0; lane < N_STREAM; lane++) begin
      for (int position = 0; position < LANE_LLR; position++) begin
        incoming.keep[lane*LANE_LLR+position] =
            i_beat.keep[lane*LANE_LLR+position] && i_tag.lane_valid[lane] && !i_tag.skip;
        if (incoming.keep[lane*LANE_LLR+position])
          incoming.data[(lane*LANE_LLR+position)*LLR_W+:LLR_W] = i_beat.llr[(lane*LANE_LLR+position)*LLR_W+:LLR_W];
      end
    end
    incoming.user[LU_TONE+:TONE_W] = i_tag.tone;
    incoming.user[LU_SYMBOL+:SYMCNT_W] = i_tag.symbol;
    incoming.user[LU_USER+:N_STREAM*USER_W] = i_tag.user;
    incoming.user[LU_LANE_VALID+:N_STREAM] = i_tag.lane_valid;
    incoming.user[LU_RU_IDX+:RU_IDX_W] = i_tag.ru_index;
    incoming.user[LU_PPDU] = i_tag.ppdu_start;
    incoming.user[LU_NO_CHANNEL] = i_tag.no_channel;
    incoming.first = i_tag.tone == '0;
    incoming.last = i_tag.last_tone;
    incoming.overflow = i_beat.overflow;
    incoming.clipped = i_beat.clipped;
  end

  // one slot in per unfrozen cycle, one out per cycle without a stall
  assign o_stall = o_llr_tvalid && !i_llr_tready;
  assign push = !i_freeze;
  assign pop = !o_stall;

  always_comb begin
    head_valid = 1'b0;
    head = slot_r[0];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (read_pointer_r == POINTER_W'(slot)) begin
        head_valid = slot_valid_r[slot];
        head = slot_r[slot];
      end
    end
  end

  always_comb begin
    slot_valid_nxt = slot_valid_r;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (push && write_pointer_r == POINTER_W'(slot)) slot_valid_nxt[slot] = i_valid;
    end
  end

  assign write_pointer_nxt = push ? next_pointer(write_pointer_r) : write_pointer_r;
  assign read_pointer_nxt = pop ? next_pointer(read_pointer_r) : read_pointer_r;
  assign tvalid_nxt = pop ? head_valid : tvalid_r;

  // starts holding one empty slot, so a beat takes two cycles from input to port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r    <= '0;
      write_pointer_r <= POINTER_W'(1);
      read_pointer_r  <= '0;
      tvalid_r        <= 1'b0;
    end else begin
      slot_valid_r    <= slot_valid_nxt;
      write_pointer_r <= write_pointer_nxt;
      read_pointer_r  <= read_pointer_nxt;
      tvalid_r        <= tvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (push && i_valid && write_pointer_r == POINTER_W'(slot)) slot_r[slot] <= incoming;
    end
    if (pop && head_valid) out_r <= head;
  end

  // llr port, quiet in reset
  assign o_llr_tvalid = i_rst_n && tvalid_r;
  assign o_llr_tdata = out_r.data;
  assign o_llr_tkeep = out_r.keep;
  assign o_llr_tuser = out_r.user;
  // the payload register has no reset, so tlast is gated to stay known
  assign o_llr_tlast = o_llr_tvalid && out_r.last;

  assign accepted = o_llr_tvalid && i_llr_tready;
  assign o_tone_out = accepted;
  assign o_saturation = accepted && out_r.overflow;
  assign o_clip = accepted && out_r.clipped;
  assign o_ppdu_tone_out = accepted && out_r.user[LU_PPDU];
  assign o_symbol_first_out = accepted && out_r.first;
  assign o_symbol_last_out = accepted && out_r.last;

`ifndef SYNTHESIS
  localparam int COUNT_W = $clog2(SLOTS + 2);

  logic [COUNT_W-1:0] count_r;

  // occupancy, kept for the checks only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= COUNT_W'(1);
    else count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  initial begin
    assert (SLOTS >= 2)
    else $fatal(1, "egress needs at least two slots");
  end

  property p_tvalid_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_stall |=> o_llr_tvalid;
  endproperty
  a_tvalid_held :
  assert property (p_tvalid_held);

  property p_payload_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_stall |=> $stable(
        {o_llr_tdata, o_llr_tkeep, o_llr_tuser, o_llr_tlast}
    );
  endproperty
  a_payload_held :
  assert property (p_payload_held);

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) push && !pop |-> count_r < COUNT_W'(SLOTS);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r >= COUNT_W'(1) && count_r <= COUNT_W'(SLOTS);
  endproperty
  a_count_range :
  assert property (p_count_range);

  property p_tag_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> i_tag_valid == i_valid;
  endproperty
  a_tag_aligned :
  assert property (p_tag_aligned);

  property p_known_valid;
    @(posedge i_clk) !$isunknown(
        o_llr_tvalid
    );
  endproperty
  a_known_valid :
  assert property (p_known_valid);

  property p_known_beat;
    @(posedge i_clk) disable iff (!i_rst_n) o_llr_tvalid |-> !$isunknown(
        {o_llr_tkeep, o_llr_tuser, o_llr_tlast}
    );
  endproperty
  a_known_beat :
  assert property (p_known_beat);

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_llr_tvalid && !o_tone_out;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);
`endif

endmodule
