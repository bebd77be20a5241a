module hsd_ingress_data
  import hsd_pkg::*;
  import hsd_ingress_pkg::*;
#(
    parameter int TONE_COUNT = hsd_pkg::N_TONE,
    localparam int PAIR_W = $clog2(TONE_COUNT / 2),
    localparam int COUNT_W = $clog2(TONE_COUNT / 2 + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // data port
    input  logic                    i_data_tvalid,
    output logic                    o_data_tready,
    input  logic [DATA_TDATA_W-1:0] i_data_tdata,
    input  logic [DATA_TUSER_W-1:0] i_data_tuser,
    input  logic                    i_data_tlast,

    // a priori port
    input  logic                  i_ap_tvalid,
    output logic                  o_ap_tready,
    input  logic [AP_TDATA_W-1:0] i_ap_tdata,
    input  logic [AP_TKEEP_W-1:0] i_ap_tkeep,
    input  logic [AP_TUSER_W-1:0] i_ap_tuser,
    input  logic                  i_ap_tlast,

    // flow control
    input logic i_stall,
    input logic i_stall_r,
    input logic i_freeze,

    // channel store state, now and after this cycle's events
    input logic                    i_active_bank,
    input logic [1:0]              i_bank_live,
    input logic [1:0][COUNT_W-1:0] i_pairs_written,
    input logic                    i_write_backlog,
    input logic                    i_active_next,
    input logic [1:0]              i_live_next,
    input logic [1:0][COUNT_W-1:0] i_pairs_next,
    input logic                    i_backlog_next,

    // channel claims wait for a beat refused for its pair and for a tone that reads the non-active bank
    output logic o_hold,

    // channel store control
    output logic                 o_swap_request,
    output logic                 o_swap_accept,
    output logic                 o_read_enable,
    output logic                 o_read_bank,
    output logic    [PAIR_W-1:0] o_read_pair,
    output logic                 o_read_enable_next,
    output logic                 o_read_bank_next,
    output logic    [PAIR_W-1:0] o_read_pair_next,
    output logic                 o_result_take,
    output logic                 o_result_odd,
    input  record_t              i_record,

    // registers
    output logic                      o_ru_read_enable,
    output logic      [ RU_IDX_W-1:0] o_ru_read_address,
    input  ru_entry_t                 i_ru_read_data,
    input  ru_entry_t [          1:0] i_ru_head,
    input  logic                      i_ru_copy_valid,
    input  logic      [   GAIN_W-1:0] i_gain,
    input  logic      [   CLIP_W-1:0] i_clip,
    input  logic                      i_ap_enable,
    input  logic                      i_ap_enable_shadow,
    input  logic      [ GAIN_A_W-1:0] i_ap_gain,
    input  logic                      i_commit_pending,
    input  logic                      i_ap_enable_next,
    input  logic                      i_ap_enable_shadow_next,
    input  logic                      i_commit_pending_next,
    input  logic      [AP_WAIT_W-1:0] i_ap_wait,
    input  logic      [AP_WAIT_W-1:0] i_ap_wait_shadow,
    input  logic                      i_ap_arm,
    output logic                      o_ap_flushing,

    // events, in the cycle the tone leaves the data slice
    output logic o_symbol_start,
    output logic o_ppdu_start_accept,
    output logic o_swap_event,
    output logic o_framing_error,
    output logic o_missing_channel,
    output logic o_ap_framing_error,
    output logic o_ap_time_out,

    // a priori buffer write
    output logic                  o_ap_write,
    output logic [ AP_SLOT_W-1:0] o_ap_write_slot,
    output logic [AP_TDATA_W-1:0] o_ap_write_data,

    // boundary
    output logic      o_job_valid,
    output tone_job_t o_job,
    output tone_tag_t o_tag
);

  localparam logic [TONE_W-1:0] LAST_TONE = TONE_W'(TONE_COUNT - 1);

  // beat decode
  logic start;
  logic marked;
  logic ppdu;
  logic is_tone;
  logic [TONE_W-1:0] tone;
  logic [PAIR_W-1:0] pair;
  logic swap_here;
  logic bank;
  logic channel;
  logic accept;
  logic tone_accept;
  logic last_tone;
  logic length_error;
  logic even_channel_r;
  tone_entry_t entry;

  // channel-pair readiness one cycle ahead
  logic tready_r;
  logic tready_nxt;
  logic pair_ready_r;
  logic pair_ready_nxt;
  logic hold_r;
  logic refused;
  logic wait_start;
  logic wait_marked;
  logic [PAIR_W-1:0] pair_next;
  logic continue_ok;
  logic active_first_ok;
  logic other_first_ok;

  // symbol state at the port
  logic in_symbol_r;
  logic in_symbol_nxt;
  logic [TONE_W-1:0] tone_r;
  logic [TONE_W-1:0] tone_nxt;
  logic [SYMCNT_W-1:0] symbol_r;
  logic [SYMCNT_W-1:0] symbol_next_r;
  logic [SYMCNT_W-1:0] symbol;
  logic [PHASE_W-1:0] phase_r;
  logic [SLOPE_W-1:0] slope_r;
  logic [PPDU_NUM_W-1:0] tag_ppdu_r;
  logic [SYMCNT_W-1:0] tag_symbol_r;

  // data slice of one tone, the head
  tone_entry_t head;
  logic head_valid;
  logic head_ready_next;
  logic leave;
  logic [AP_TDATA_W-1:0] ap_bytes;

  assign start = i_data_tuser[DU_START];
  assign marked = start && i_data_tuser[DU_MARK];
  assign ppdu = marked && i_data_tuser[DU_PPDU];
  assign is_tone = start || in_symbol_r;
  assign tone = start ? '0 : tone_r;
  assign pair = tone[PAIR_W:1];

  // bank of the beat, a marked start swaps first
  assign swap_here = marked && i_bank_live[!i_active_bank];
  assign bank = swap_here ? !i_active_bank : i_active_bank;

  // a start needs pair 0 of its bank, only a start inside a symbol can find it unwritten
  always_comb begin
    if (start) begin
      channel = i_bank_live[bank] && i_pairs_written[bank] != '0;
    end else if (tone[0]) begin
      channel = i_bank_live[bank] && even_channel_r;
    end else begin
      channel = i_bank_live[bank];
    end
  end

  assign o_data_tready = tready_r && i_rst_n;
  assign accept = i_data_tvalid && o_data_tready;
  assign tone_accept = accept && is_tone;

  // symbol framing
  assign last_tone = i_data_tlast || tone == LAST_TONE;
  assign length_error = i_data_tlast != (tone == LAST_TONE);
  assign symbol = ppdu ? '0 : symbol_next_r;

  // the bank state changes at the port, its events travel with the tone
  assign o_swap_request = accept && marked;
  assign o_swap_accept = accept && swap_here;

  always_comb begin
    in_symbol_nxt = in_symbol_r;
    tone_nxt = tone_r;
    if (tone_accept) begin
      in_symbol_nxt = !last_tone;
      tone_nxt = tone + 1'b1;
    end
  end

  // Readiness for the next cycle from the state after this cycle, exact for a refused beat since it must stay
  // unchanged, and good for any kind of beat otherwise.
  assign refused = i_data_tvalid && !accept;
  assign wait_start = i_data_tuser[DU_START];
  assign wait_marked = wait_start && i_data_tuser[DU_MARK];
  assign pair_next = tone_nxt[PAIR_W:1];
  assign continue_ok = tone_nxt[0] || !i_live_next[i_active_next] || i_pairs_next[i_active_next] > COUNT_W'(pair_next);
  assign active_first_ok = !i_live_next[i_active_next] || i_pairs_next[i_active_next] != '0;
  assign other_first_ok = !i_live_next[!i_active_next] || i_pairs_next[!i_active_next] != '0;

  always_comb begin
    if (refused && !wait_start) begin
      pair_ready_nxt = !in_symbol_nxt || continue_ok;
    end else if (refused && wait_marked && i_live_next[!i_active_next]) begin
      pair_ready_nxt = i_pairs_next[!i_active_next] != '0;
    end else if (refused) begin
      pair_ready_nxt = active_first_ok;
    end else if (in_symbol_nxt) begin
      pair_ready_nxt = continue_ok;
    end else begin
      pair_ready_nxt = active_first_ok && other_first_ok;
    end
  end

  // The head term takes a beat only while the head of the next cycle will be decided in it, so the beat before
  // leaves by then. The backlog term only rises after framing errors, when reads of one bank come faster than
  // every other cycle.
  assign tready_nxt = pair_ready_nxt && head_ready_next && !i_stall && !i_backlog_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r     <= 1'b1;
      pair_ready_r <= 1'b1;
      hold_r       <= 1'b0;
    end else begin
      tready_r     <= tready_nxt;
      pair_ready_r <= pair_ready_nxt;
      hold_r       <= refused && !pair_ready_r;
    end
  end

  // a marked start that waits at the port holds claims, or a set could take the bank it is about to swap in
  assign o_hold = hold_r || (refused && marked);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_symbol_r    <= 1'b0;
      tone_r         <= '0;
      even_channel_r <= 1'b0;
      symbol_r       <= '0;
      symbol_next_r  <= '0;
      tag_ppdu_r     <= '0;
      tag_symbol_r   <= '0;
    end else begin
      in_symbol_r <= in_symbol_nxt;
      tone_r      <= tone_nxt;
      if (tone_accept && !tone[0]) begin
        even_channel_r <= channel;
      end
      if (accept && start) begin
        symbol_r      <= symbol;
        symbol_next_r <= symbol + 1'b1;
        tag_ppdu_r    <= i_data_tuser[DU_PPDU_NUM+:PPDU_NUM_W];
        tag_symbol_r  <= i_data_tuser[DU_SYMBOL+:SYMCNT_W];
      end
    end
  end

  // phase and slope hold for the whole symbol
  always_ff @(posedge i_clk) begin
    if (accept && start) begin
      phase_r <= i_data_tuser[DU_PHASE+:PHASE_W];
      slope_r <= i_data_tuser[DU_SLOPE+:SLOPE_W];
    end
  end

  // the tag takes the fields of the symbol's start beat
  always_comb begin
    entry.y = i_data_tdata;
    entry.tone = tone;
    entry.skip = i_data_tuser[DU_SKIP];
    entry.start = start;
    entry.ppdu = ppdu;
    entry.cut = start && in_symbol_r;
    entry.last_tone = last_tone;
    entry.symbol = start ? symbol : symbol_r;
    entry.phase = start ? i_data_tuser[DU_PHASE+:PHASE_W] : phase_r;
    entry.slope = start ? i_data_tuser[DU_SLOPE+:SLOPE_W] : slope_r;
    entry.bank = bank;
    entry.channel = channel;
    entry.tag.ppdu = start ? i_data_tuser[DU_PPDU_NUM+:PPDU_NUM_W] : tag_ppdu_r;
    entry.tag.symbol = start ? i_data_tuser[DU_SYMBOL+:SYMCNT_W] : tag_symbol_r;
    entry.tag.tone = tone;
    entry.framing_error = (start && in_symbol_r) || length_error;
    entry.missing_channel = (marked && !swap_here) || !channel;
    entry.swap = swap_here;
  end

  // data slice, a tone enters when accepted and leaves once the a priori side decides it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= tone_accept || (head_valid && !leave);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tone_accept) begin
      head <= entry;
    end
  end

  hsd_ingress_apriori u_apriori (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_ap_tvalid            (i_ap_tvalid),
      .o_ap_tready            (o_ap_tready),
      .i_ap_tdata             (i_ap_tdata),
      .i_ap_tkeep             (i_ap_tkeep),
      .i_ap_tuser             (i_ap_tuser),
      .i_ap_tlast             (i_ap_tlast),
      .i_stall                (i_stall),
      .i_stall_r              (i_stall_r),
      .i_ap_enable            (i_ap_enable),
      .i_ap_enable_shadow     (i_ap_enable_shadow),
      .i_commit_pending       (i_commit_pending),
      .i_ap_enable_next       (i_ap_enable_next),
      .i_ap_enable_shadow_next(i_ap_enable_shadow_next),
      .i_commit_pending_next  (i_commit_pending_next),
      .i_ap_wait              (i_ap_wait),
      .i_ap_wait_shadow       (i_ap_wait_shadow),
      .i_arm                  (i_ap_arm),
      .i_head_valid           (head_valid),
      .i_head_start           (head.start),
      .i_head_ppdu            (head.ppdu),
      .i_head_cut             (head.cut),
      .i_head_last            (head.last_tone),
      .i_head_tag             (head.tag),
      .i_beat_accept          (tone_accept),
      .i_beat_start           (start),
      .i_beat_ppdu            (ppdu),
      .i_beat_cut             (entry.cut),
      .i_beat_tag             (entry.tag),
      .o_ready_next           (head_ready_next),
      .o_leave                (leave),
      .o_bytes                (ap_bytes),
      .o_framing_error        (o_ap_framing_error),
      .o_time_out             (o_ap_time_out),
      .o_flushing             (o_ap_flushing)
  );

  // events of the tone that leaves
  assign o_symbol_start = leave && head.start;
  assign o_ppdu_start_accept = leave && head.ppdu;
  assign o_swap_event = leave && head.swap;
  assign o_framing_error = leave && head.framing_error;
  assign o_missing_channel = leave && head.missing_channel;

  hsd_ingress_front #(
      .TONE_COUNT(TONE_COUNT)
  ) u_front (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_freeze          (i_freeze),
      .i_leave           (leave),
      .i_tone            (head),
      .i_ap_bytes        (ap_bytes),
      .o_read_enable     (o_read_enable),
      .o_read_bank       (o_read_bank),
      .o_read_pair       (o_read_pair),
      .o_read_enable_next(o_read_enable_next),
      .o_read_bank_next  (o_read_bank_next),
      .o_read_pair_next  (o_read_pair_next),
      .o_result_take     (o_result_take),
      .o_result_odd      (o_result_odd),
      .i_record          (i_record),
      .o_ru_read_enable  (o_ru_read_enable),
      .o_ru_read_address (o_ru_read_address),
      .i_ru_read_data    (i_ru_read_data),
      .i_ru_head         (i_ru_head),
      .i_ru_copy_valid   (i_ru_copy_valid),
      .i_gain            (i_gain),
      .i_clip            (i_clip),
      .i_ap_gain         (i_ap_gain),
      .o_ap_write        (o_ap_write),
      .o_ap_write_slot   (o_ap_write_slot),
      .o_ap_write_data   (o_ap_write_data),
      .o_job_valid       (o_job_valid),
      .o_job             (o_job),
      .o_tag             (o_tag)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // handshake
  assert property (i_data_tvalid && !o_data_tready |=> i_data_tvalid && $stable(
      {i_data_tdata, i_data_tuser, i_data_tlast}
  ))
  else $error("hsd_ingress_data: data beat withdrawn or changed before it was accepted");

  assert property (disable iff (1'b0) !i_rst_n |-> !o_data_tready)
  else $error("hsd_ingress_data: ready in reset");

  assert property (disable iff (1'b0) o_data_tready == (i_rst_n && tready_r))
  else $error("hsd_ingress_data: ready is not its flop gated by reset");

  assert property (disable iff (1'b0) i_rst_n && $past(i_rst_n) |-> tready_r == $past(tready_nxt))
  else $error("hsd_ingress_data: ready flop does not hold the decision of the cycle before");

  assert property (i_stall_r |-> !o_data_tready && !leave)
  else $error("hsd_ingress_data: ready or a tone leaving in the cycle after a stall");

  assert property (i_write_backlog |-> !o_data_tready)
  else $error("hsd_ingress_data: ready while record pairs wait");

  // data slice: a tone is taken only when the head leaves or there is none, and the head leaves only when decided
  assert property (tone_accept |-> !head_valid || leave)
  else $error("hsd_ingress_data: tone %0d taken while the head %0d stays", tone, head.tone);

  assert property (o_data_tready && head_valid |-> leave)
  else $error("hsd_ingress_data: ready while the head %0d is not leaving", head.tone);

  assert property (leave |-> head_valid)
  else $error("hsd_ingress_data: a tone left an empty data slice");

  assert property (head_valid && !leave |=> head_valid && $stable(head))
  else $error("hsd_ingress_data: waiting head lost or changed");

  assert property (tone_accept |=> head_valid && head == $past(entry))
  else $error("hsd_ingress_data: accepted tone is not the head of the next cycle");

  // the pair of every tone with channel is written before the tone is taken
  assert property (tone_accept && channel && !tone[0] |-> i_pairs_written[bank] > COUNT_W'(pair))
  else $error("hsd_ingress_data: tone %0d taken before pair %0d of bank %0d was written", tone, pair, bank);

  assert property (tone_accept && !start && channel |-> bank == i_active_bank)
  else $error("hsd_ingress_data: tone %0d reads a bank other than its symbol's", tone);

  // A marked start is taken only when the head leaves, so the head never reads a bank that a later swap made
  // non-active, and no claim has restarted its bank, whose pair was written when the tone was taken.
  assert property (head_valid && head.channel |-> head.bank == i_active_bank)
  else $error("hsd_ingress_data: head %0d waits for bank %0d, which is no longer active", head.tone, head.bank);

  assert property (leave && head.channel && !head.tone[0] && i_bank_live[head.bank] |-> i_pairs_written[head.bank] > COUNT_W'(
      head.tone[PAIR_W:1]
  ))
  else $error("hsd_ingress_data: tone %0d leaves for a bank that a claim restarted", head.tone);

  assert property (hold_r |-> $past(refused) && !$past(pair_ready_r))
  else $error("hsd_ingress_data: claim hold without a beat refused for its pair");

  assert property (in_symbol_r |-> tone_r != '0)
  else $error("hsd_ingress_data: tone count zero inside a frame");

  cover property (tone_accept && swap_here);
  cover property (refused && !pair_ready_r && !i_stall_r);
  cover property (refused && $past(refused) && !pair_ready_r && hold_r);
  cover property (tone_accept && start && in_symbol_r && i_bank_live[bank] && !channel);
  cover property (tone_accept && tone[0] && i_bank_live[bank] && !channel);
  cover property (o_framing_error);
  cover property (refused && pair_ready_r && !i_stall_r && !i_write_backlog);
  cover property (i_write_backlog);
  cover property (refused && head_valid && pair_ready_r && !i_stall_r && !i_write_backlog);
  cover property (tone_accept && start && leave);
  cover property (refused && marked && !hold_r && head_valid);
  cover property (refused && marked && !hold_r && !head_valid);
  cover property (leave && tone_accept && head.start);
`endif

endmodule
