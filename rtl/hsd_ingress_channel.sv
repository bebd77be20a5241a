module hsd_ingress_channel
  import hsd_pkg::*;
#(
    parameter int TONE_COUNT = hsd_pkg::N_TONE,
    localparam int TAG_W = TONE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // channel-estimate port
    input  logic                  i_ch_tvalid,
    output logic                  o_ch_tready,
    input  logic [CH_TDATA_W-1:0] i_ch_tdata,
    input  logic [CH_TUSER_W-1:0] i_ch_tuser,
    input  logic                  i_ch_tlast,

    // claim holds: a swapping beat accepted now, a data beat waiting for a pair
    input logic i_swap_accept,
    input logic i_hold,

    // channel store
    input  logic       i_claim_bank,
    output logic       o_claim,
    output logic [1:0] o_discard,

    // events
    output logic o_framing_error,
    output logic o_set_done,

    // qr input
    output logic                            o_sqr_valid,
    output logic [N_RX*N_STREAM*CPLX_W-1:0] o_sqr_h,
    output logic [                NV_W-1:0] o_sqr_nv,
    output logic [               TAG_W-1:0] o_sqr_tag
);

  localparam logic [TONE_W-1:0] LAST_TONE = TONE_W'(TONE_COUNT - 1);
  localparam int SLICE_DEPTH = 2;
  localparam int SLICE_COUNT_W = $clog2(SLICE_DEPTH + 1);

  typedef struct packed {
    logic [CH_TDATA_W-1:0] data;
    logic                  first;
    logic                  last;
  } beat_t;

  // register slice
  beat_t [SLICE_DEPTH-1:0] slice_r;
  beat_t [SLICE_DEPTH-1:0] slice_nxt;
  logic [SLICE_COUNT_W-1:0] count_r;
  logic [SLICE_COUNT_W-1:0] count_nxt;
  logic [SLICE_COUNT_W-1:0] count_popped;
  logic ready_r;
  logic push;
  logic pop;

  // head decode
  beat_t head;
  logic head_valid;
  logic seen_r;
  logic fresh;
  logic held;
  logic in_set_r;
  logic in_set_nxt;
  logic [TONE_W-1:0] tone_r;
  logic [TONE_W-1:0] tone_nxt;
  logic bank_r;
  logic bank_nxt;
  logic [TONE_W-1:0] tone;
  logic beat_bank;
  logic in_frame;
  logic cut;
  logic length_error;
  logic set_end;
  logic issue;

  logic sqr_valid_r;
  logic [N_RX*N_STREAM*CPLX_W-1:0] sqr_h_r;
  logic [NV_W-1:0] sqr_nv_r;
  logic [TAG_W-1:0] sqr_tag_r;

  assign o_ch_tready = ready_r && i_rst_n;
  assign push = i_ch_tvalid && o_ch_tready;

  // a first beat at the head waits while a swap or a data wait holds its claim
  assign head = slice_r[0];
  assign head_valid = count_r != '0;
  assign fresh = head_valid && !seen_r;
  assign held = head.first && (i_swap_accept || i_hold);
  assign pop = head_valid && !held;

  always_comb begin
    slice_nxt = slice_r;
    if (pop) begin
      slice_nxt[0] = slice_r[1];
    end
    count_popped = count_r - SLICE_COUNT_W'(pop);
    if (push) begin
      slice_nxt[count_popped[0]] = '{data: i_ch_tdata, first: i_ch_tuser[0], last: i_ch_tlast};
    end
    count_nxt = count_popped + SLICE_COUNT_W'(push);
  end

  // beat position in its set
  assign in_frame = head.first || in_set_r;
  assign tone = head.first ? '0 : tone_r;
  assign beat_bank = head.first ? i_claim_bank : bank_r;
  assign set_end = head.last || tone == LAST_TONE;
  assign length_error = head.last != (tone == LAST_TONE);
  assign cut = fresh && head.first && in_set_r;
  assign issue = pop && in_frame;

  assign o_claim = pop && head.first;

  // a set cut short is discarded when the first beat reaches the head, unless that beat claims the same bank now
  always_comb begin
    o_discard = '0;
    if (cut && !(o_claim && bank_r == i_claim_bank)) begin
      o_discard[bank_r] = 1'b1;
    end
    if (issue && length_error) begin
      o_discard[beat_bank] = 1'b1;
    end
  end

  // every error of a beat is raised in its first cycle at the head
  assign o_framing_error = fresh && (cut || (in_frame && length_error));
  assign o_set_done = issue && !length_error && set_end;

  always_comb begin
    in_set_nxt = in_set_r;
    tone_nxt   = tone_r;
    bank_nxt   = bank_r;
    if (cut) begin
      in_set_nxt = 1'b0;
    end
    if (issue) begin
      in_set_nxt = !set_end;
      tone_nxt   = tone + 1'b1;
      bank_nxt   = beat_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      ready_r     <= 1'b1;
      seen_r      <= 1'b0;
      in_set_r    <= 1'b0;
      tone_r      <= '0;
      bank_r      <= 1'b0;
      sqr_valid_r <= 1'b0;
    end else begin
      count_r     <= count_nxt;
      ready_r     <= count_nxt != SLICE_COUNT_W'(SLICE_DEPTH);
      seen_r      <= head_valid && !pop;
      in_set_r    <= in_set_nxt;
      tone_r      <= tone_nxt;
      bank_r      <= bank_nxt;
      sqr_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    slice_r <= slice_nxt;
  end

  // a held first beat goes to the qr in its claim cycle, so its tag names the bank it claimed
  always_ff @(posedge i_clk) begin
    if (issue) begin
      sqr_h_r   <= head.data[N_RX*N_STREAM*CPLX_W-1:0];
      sqr_nv_r  <= head.data[CH_TDATA_W-1-:NV_W];
      sqr_tag_r <= {beat_bank, tone};
    end
  end

  assign o_sqr_valid = sqr_valid_r;
  assign o_sqr_h = sqr_h_r;
  assign o_sqr_nv = sqr_nv_r;
  assign o_sqr_tag = sqr_tag_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_ch_tvalid && !o_ch_tready |=> i_ch_tvalid && $stable({i_ch_tdata, i_ch_tuser, i_ch_tlast}))
  else $error("hsd_ingress_channel: channel beat withdrawn or changed before it was accepted");

  assert property (disable iff (1'b0) o_ch_tready == (i_rst_n && ready_r))
  else $error("hsd_ingress_channel: ready is not its flop gated by reset");

  assert property (disable iff (1'b0) i_rst_n && $past(
      i_rst_n
  ) |-> ready_r == ($past(
      count_nxt
  ) != SLICE_COUNT_W'(SLICE_DEPTH)))
  else $error("hsd_ingress_channel: ready flop does not follow the slice");

  assert property (push |-> count_popped != SLICE_COUNT_W'(SLICE_DEPTH))
  else $error("hsd_ingress_channel: register slice overflow");

  assert property (count_r <= SLICE_COUNT_W'(SLICE_DEPTH))
  else $error("hsd_ingress_channel: register slice count %0d", count_r);

  assert property (head_valid && !pop |=> head_valid && $stable(head))
  else $error("hsd_ingress_channel: held beat lost or changed at the head");

  assert property (count_r == SLICE_COUNT_W'(SLICE_DEPTH) && !pop |=> $stable(slice_r[1]))
  else $error("hsd_ingress_channel: skid beat lost behind a held head");

  assert property (head_valid && !pop |-> head.first && (i_swap_accept || i_hold))
  else $error("hsd_ingress_channel: head held without a claim hold");

  assert property (o_claim |-> !i_swap_accept && !i_hold)
  else $error("hsd_ingress_channel: claim during a swap or a data wait");

  assert property (in_set_r |-> tone_r != '0)
  else $error("hsd_ingress_channel: tone count zero inside a frame");

  cover property (o_set_done);
  cover property (o_framing_error && o_claim);
  cover property (issue && head.first && head.last);
  cover property (head_valid && head.first && i_swap_accept);
  cover property (head_valid && head.first && i_hold && !i_swap_accept);
  cover property (cut && !o_claim);
  cover property (i_ch_tvalid && !o_ch_tready);
`endif

endmodule
