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

    // a swapping marked beat is accepted in this cycle
    input logic i_swap_accept,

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

  logic accept;
  logic first;
  logic in_set_r;
  logic in_set_nxt;
  logic [TONE_W-1:0] tone_r;
  logic [TONE_W-1:0] tone_nxt;
  logic bank_r;
  logic bank_nxt;
  logic [TONE_W-1:0] tone;
  logic beat_bank;
  logic in_frame;
  logic length_error;
  logic set_end;

  logic sqr_valid_r;
  logic [N_RX*N_STREAM*CPLX_W-1:0] sqr_h_r;
  logic [NV_W-1:0] sqr_nv_r;
  logic [TAG_W-1:0] sqr_tag_r;

  assign o_ch_tready = i_rst_n && !i_swap_accept;
  assign accept = i_ch_tvalid && o_ch_tready;
  assign first = i_ch_tuser[0];

  // beat position in its set
  assign in_frame = first || in_set_r;
  assign tone = first ? '0 : tone_r;
  assign beat_bank = first ? i_claim_bank : bank_r;
  assign set_end = i_ch_tlast || tone == LAST_TONE;
  assign length_error = i_ch_tlast != (tone == LAST_TONE);

  assign o_claim = accept && first;

  // a set is discarded on a wrong length or a first beat inside it
  always_comb begin
    o_discard = '0;
    if (accept && first && in_set_r && bank_r != i_claim_bank) begin
      o_discard[bank_r] = 1'b1;
    end
    if (accept && in_frame && length_error) begin
      o_discard[beat_bank] = 1'b1;
    end
  end

  assign o_framing_error = accept && ((first && in_set_r) || (in_frame && length_error));
  assign o_set_done = accept && in_frame && !length_error && set_end;

  always_comb begin
    in_set_nxt = in_set_r;
    tone_nxt   = tone_r;
    bank_nxt   = bank_r;
    if (accept && in_frame) begin
      in_set_nxt = !set_end;
      tone_nxt   = tone + 1'b1;
      bank_nxt   = beat_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_set_r    <= 1'b0;
      tone_r      <= '0;
      bank_r      <= 1'b0;
      sqr_valid_r <= 1'b0;
    end else begin
      in_set_r    <= in_set_nxt;
      tone_r      <= tone_nxt;
      bank_r      <= bank_nxt;
      sqr_valid_r <= accept && in_frame;
    end
  end

  // every beat of a set goes to the qr, the store drops what is discarded
  always_ff @(posedge i_clk) begin
    if (accept && in_frame) begin
      sqr_h_r   <= i_ch_tdata[N_RX*N_STREAM*CPLX_W-1:0];
      sqr_nv_r  <= i_ch_tdata[CH_TDATA_W-1-:NV_W];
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

  assert property (disable iff (1'b0) !i_rst_n |-> !o_ch_tready)
  else $error("hsd_ingress_channel: ready in reset");

  assert property (in_set_r |-> tone_r != '0)
  else $error("hsd_ingress_channel: tone count zero inside a frame");

  assert property (o_claim |-> !i_swap_accept)
  else $error("hsd_ingress_channel: claim in a swap cycle");

  cover property (o_set_done);
  cover property (o_framing_error && o_claim);
  cover property (accept && first && i_ch_tlast);
`endif

endmodule
