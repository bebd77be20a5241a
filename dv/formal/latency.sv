module formal_latency
  import hsd_pkg::*;
#(
    parameter int ROTATE_STAGES = 2,
    parameter int LEVELS        = 2,
    parameter int LEVEL_STAGES  = 2,
    parameter int LLR_STAGES    = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_leave,
    input logic i_mark,
    input logic i_llr_tready
);

  // a tone leaves the data slice one cycle after its input cycle at the earliest, so its latency from there is one less
  localparam int FRONT_STAGES = INGRESS_DEPTH - 2;
  localparam int TONE_LATENCY = INGRESS_DEPTH - 1 + ROTATE_STAGES + LEVELS * LEVEL_STAGES + LLR_STAGES + EGRESS_DEPTH;

  logic                         started = 1'b0;
  logic                         stall;
  logic                         stall_r;
  logic                         freeze_ingress;
  logic                         freeze_rotate;
  logic      [      LEVELS-1:0] freeze_tree;
  logic                         freeze_llr;
  logic                         freeze_egress;
  tone_tag_t                    leaving_tag;
  logic                         tag_valid;
  tone_tag_t                    tag;
  logic                         llr_tvalid;
  logic      [ LLR_TUSER_W-1:0] llr_tuser;

  // the ingress front: a tone that leaves the data slice, three stages that never freeze, the boundary register
  logic      [FRONT_STAGES-1:0] front_valid_r;
  tone_tag_t [FRONT_STAGES-1:0] front_tag_r;
  logic                         boundary_valid_r;
  tone_tag_t                    boundary_tag_r;

  // a free mark per tone, so a lost, repeated or reordered tone shows for some choice of marks
  always_comb begin
    leaving_tag = '0;
    leaving_tag.symbol = SYMCNT_W'(i_mark);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_valid_r <= '0;
      boundary_valid_r <= 1'b0;
    end else begin
      front_valid_r <= {front_valid_r[FRONT_STAGES-2:0], i_leave};
      if (!freeze_ingress) boundary_valid_r <= front_valid_r[FRONT_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    front_tag_r <= {front_tag_r[FRONT_STAGES-2:0], leaving_tag};
    if (!freeze_ingress) boundary_tag_r <= front_tag_r[FRONT_STAGES-1];
  end

  hsd_timing #(
      .ROTATE_STAGES(ROTATE_STAGES),
      .LEVELS       (LEVELS),
      .LEVEL_STAGES (LEVEL_STAGES),
      .LLR_STAGES   (LLR_STAGES)
  ) u_timing (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stall           (stall),
      .o_stall_r         (stall_r),
      .o_freeze_ingress  (freeze_ingress),
      .o_freeze_rotate   (freeze_rotate),
      .o_freeze_tree     (freeze_tree),
      .o_freeze_llr      (freeze_llr),
      .o_freeze_egress   (freeze_egress),
      .i_tag_valid       (boundary_valid_r),
      .i_tag             (boundary_tag_r),
      .o_tag_valid       (tag_valid),
      .o_tag             (tag),
      .i_symbol_start    (1'b0),
      .i_deadline        ('0),
      .i_symbol_first_out(1'b0),
      .i_symbol_last_out (1'b0),
      .o_deadline_miss   (),
      .o_timer_overflow  ()
  );

  // the datapath valid lines equal the tag line's, so the tag valid stands in for hsd_llr's
  hsd_egress u_egress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_freeze          (freeze_egress),
      .i_valid           (tag_valid),
      .i_beat            ('0),
      .i_tag_valid       (tag_valid),
      .i_tag             (tag),
      .o_llr_tvalid      (llr_tvalid),
      .i_llr_tready      (i_llr_tready),
      .o_llr_tdata       (),
      .o_llr_tkeep       (),
      .o_llr_tuser       (llr_tuser),
      .o_llr_tlast       (),
      .o_stall           (stall),
      .o_tone_out        (),
      .o_saturation      (),
      .o_clip            (),
      .o_ppdu_tone_out   (),
      .o_symbol_first_out(),
      .o_symbol_last_out ()
  );

  hsd_latency_check #(
      .LATENCY(TONE_LATENCY),
      .ID_W   (1)
  ) check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tone      (i_leave),
      .i_tone_hold (1'b0),
      .i_tone_id   (i_mark),
      .i_llr_tvalid(llr_tvalid),
      .i_llr_tready(i_llr_tready),
      .i_llr_id    (llr_tuser[LU_SYMBOL])
  );

  // the freeze copies agree, and the boundary freezes only over an empty slot
  logic freeze_agrees;
  logic boundary_safe;

  assign freeze_agrees = freeze_rotate == freeze_ingress && freeze_llr == freeze_ingress &&
      freeze_egress == freeze_ingress && freeze_tree == {LEVELS{freeze_ingress}};
  assign boundary_safe = !freeze_ingress || !front_valid_r[FRONT_STAGES-1];

  assert property (@(posedge i_clk) !i_rst_n || freeze_agrees);
  assert property (@(posedge i_clk) !i_rst_n || boundary_safe);

  // no tone leaves the data slice in reset or in the cycle after a stall
  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_leave || (i_rst_n && !stall_r));
  end

endmodule
