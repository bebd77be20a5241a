module hsd_top
  import hsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // channel-estimate port
    input  logic                  i_ch_tvalid,
    output logic                  o_ch_tready,
    input  logic [CH_TDATA_W-1:0] i_ch_tdata,
    input  logic [CH_TUSER_W-1:0] i_ch_tuser,
    input  logic                  i_ch_tlast,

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

    // llr port
    output logic                   o_llr_tvalid,
    input  logic                   i_llr_tready,
    output logic [LLR_TDATA_W-1:0] o_llr_tdata,
    output logic [LLR_TKEEP_W-1:0] o_llr_tkeep,
    output logic [LLR_TUSER_W-1:0] o_llr_tuser,
    output logic                   o_llr_tlast,

    // apb4
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    output logic o_irq
);

  localparam int PAIR_W = $clog2(N_TONE / 2);
  localparam int COUNT_W = $clog2(N_TONE / 2 + 1);
  localparam int SIDE_W = $bits(llr_side_t);

  if (LATENCY > LATENCY_MAX) begin : g_latency_check
    $error("latency %0d exceeds %0d", LATENCY, LATENCY_MAX);
  end

  // qr
  logic                                               sqr_in_valid;
  logic       [N_RX*N_STREAM*CPLX_W-1:0]              sqr_in_h;
  logic       [                NV_W-1:0]              sqr_in_nv;
  logic       [           SQR_TAG_W-1:0]              sqr_in_tag;
  logic                                               sqr_out_valid;
  record_t                                            sqr_out_record;
  logic       [           SQR_TAG_W-1:0]              sqr_out_tag;
  logic                                               sqr_out_overflow;

  // channel store
  logic                                               claim;
  logic       [                     1:0]              discard;
  logic                                               swap_request;
  logic                                               active_next;
  logic       [                     1:0]              live_next;
  logic       [                     1:0][COUNT_W-1:0] pairs_next;
  logic                                               backlog_next;
  logic                                               claim_bank;
  logic       [                     1:0]              bank_live;
  logic       [                     1:0][COUNT_W-1:0] pairs_written;
  logic                                               write_backlog;
  logic                                               read_enable;
  logic                                               read_bank;
  logic       [              PAIR_W-1:0]              read_pair;
  logic                                               read_enable_next;
  logic                                               read_bank_next;
  logic       [              PAIR_W-1:0]              read_pair_next;
  logic                                               result_take;
  logic                                               result_odd;
  record_t                                            record;

  // registers to ingress
  logic                                               ru_read_enable;
  logic       [            RU_IDX_W-1:0]              ru_read_address;
  ru_entry_t                                          ru_read_data;
  ru_entry_t  [                     1:0]              ru_head;
  logic                                               ru_copy_valid;
  logic       [              GAIN_W-1:0]              gain;
  logic       [              CLIP_W-1:0]              clip;
  logic       [          DEADLINE_W-1:0]              deadline;
  logic                                               ap_enable;
  logic                                               ap_enable_shadow;
  logic       [            GAIN_A_W-1:0]              ap_gain;
  logic                                               commit_pending;
  logic       [           AP_WAIT_W-1:0]              ap_wait;
  logic       [           AP_WAIT_W-1:0]              ap_wait_shadow;
  logic                                               ap_arm;
  logic                                               ap_flushing;

  // a priori buffer
  logic                                               ap_write;
  logic       [           AP_SLOT_W-1:0]              ap_write_slot;
  logic       [          AP_TDATA_W-1:0]              ap_write_data;
  logic                                               ap_read;
  logic       [           AP_SLOT_W-1:0]              ap_read_slot;
  logic       [          AP_TDATA_W-1:0]              ap_read_data;

  // flow control
  logic                                               stall;
  logic                                               stall_r;
  logic                                               freeze_ingress;
  logic                                               freeze_rotate;
  logic       [             N_LEVEL-1:0]              freeze_tree;
  logic                                               freeze_llr;
  logic                                               freeze_egress;

  // boundary
  logic                                               job_valid;
  tone_job_t                                          job;
  tone_tag_t                                          job_tag;

  // input-side events and status
  logic                                               symbol_start;
  logic                                               ppdu_start_accept;
  logic                                               ap_enable_next;
  logic                                               ap_enable_shadow_next;
  logic                                               commit_pending_next;
  logic                                               swap_event;
  logic                                               data_framing_error;
  logic                                               channel_framing_error;
  logic                                               set_done;
  logic                                               swap;
  logic                                               missing_channel;
  logic                                               ap_framing_error;
  logic                                               ap_time_out;
  logic       [                     1:0][        2:0] bank_state;
  logic                                               active_bank;

  // detection
  logic                                               rotate_valid;
  level_row_t [             N_LEVEL-1:0]              rotate_rows;
  llr_side_t                                          rotate_side;
  logic                                               tree_valid;
  survivor_t  [              K_BEST-1:0]              tree_survivors;
  logic       [              SIDE_W-1:0]              tree_side;
  logic                                               tree_overflow;
  logic                                               llr_valid;
  llr_beat_t                                          llr_beat;
  logic                                               tag_valid;
  tone_tag_t                                          tag;

  // output-side events
  logic                                               tone_out;
  logic                                               saturation;
  logic                                               clip_out;
  logic                                               ppdu_tone_out;
  logic                                               symbol_first_out;
  logic                                               symbol_last_out;
  logic                                               deadline_miss;
  logic                                               timer_overflow;

  hsd_ingress u_ingress (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_ch_tvalid            (i_ch_tvalid),
      .o_ch_tready            (o_ch_tready),
      .i_ch_tdata             (i_ch_tdata),
      .i_ch_tuser             (i_ch_tuser),
      .i_ch_tlast             (i_ch_tlast),
      .i_data_tvalid          (i_data_tvalid),
      .o_data_tready          (o_data_tready),
      .i_data_tdata           (i_data_tdata),
      .i_data_tuser           (i_data_tuser),
      .i_data_tlast           (i_data_tlast),
      .i_ap_tvalid            (i_ap_tvalid),
      .o_ap_tready            (o_ap_tready),
      .i_ap_tdata             (i_ap_tdata),
      .i_ap_tkeep             (i_ap_tkeep),
      .i_ap_tuser             (i_ap_tuser),
      .i_ap_tlast             (i_ap_tlast),
      .o_sqr_valid            (sqr_in_valid),
      .o_sqr_h                (sqr_in_h),
      .o_sqr_nv               (sqr_in_nv),
      .o_sqr_tag              (sqr_in_tag),
      .o_claim                (claim),
      .o_discard              (discard),
      .o_swap_request         (swap_request),
      .i_swap                 (swap),
      .i_claim_bank           (claim_bank),
      .i_active_bank          (active_bank),
      .i_bank_live            (bank_live),
      .i_pairs_written        (pairs_written),
      .i_write_backlog        (write_backlog),
      .i_active_next          (active_next),
      .i_live_next            (live_next),
      .i_pairs_next           (pairs_next),
      .i_backlog_next         (backlog_next),
      .o_read_enable          (read_enable),
      .o_read_bank            (read_bank),
      .o_read_pair            (read_pair),
      .o_read_enable_next     (read_enable_next),
      .o_read_bank_next       (read_bank_next),
      .o_read_pair_next       (read_pair_next),
      .o_result_take          (result_take),
      .o_result_odd           (result_odd),
      .i_record               (record),
      .o_ru_read_enable       (ru_read_enable),
      .o_ru_read_address      (ru_read_address),
      .i_ru_read_data         (ru_read_data),
      .i_ru_head              (ru_head),
      .i_ru_copy_valid        (ru_copy_valid),
      .i_gain                 (gain),
      .i_clip                 (clip),
      .i_ap_enable            (ap_enable),
      .i_ap_enable_shadow     (ap_enable_shadow),
      .i_ap_gain              (ap_gain),
      .i_commit_pending       (commit_pending),
      .i_ap_enable_next       (ap_enable_next),
      .i_ap_enable_shadow_next(ap_enable_shadow_next),
      .i_commit_pending_next  (commit_pending_next),
      .i_ap_wait              (ap_wait),
      .i_ap_wait_shadow       (ap_wait_shadow),
      .i_ap_arm               (ap_arm),
      .o_ap_flushing          (ap_flushing),
      .i_stall                (stall),
      .i_stall_r              (stall_r),
      .i_freeze               (freeze_ingress),
      .o_job_valid            (job_valid),
      .o_job                  (job),
      .o_tag                  (job_tag),
      .o_symbol_start         (symbol_start),
      .o_ppdu_start_accept    (ppdu_start_accept),
      .o_swap_event           (swap_event),
      .o_data_framing_error   (data_framing_error),
      .o_channel_framing_error(channel_framing_error),
      .o_set_done             (set_done),
      .o_missing_channel      (missing_channel),
      .o_ap_framing_error     (ap_framing_error),
      .o_ap_time_out          (ap_time_out),
      .o_ap_write             (ap_write),
      .o_ap_write_slot        (ap_write_slot),
      .o_ap_write_data        (ap_write_data)
  );

  hsd_apriori_buffer u_apriori_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write     (ap_write),
      .i_write_slot(ap_write_slot),
      .i_write_data(ap_write_data),
      .i_read      (ap_read),
      .i_read_slot (ap_read_slot),
      .o_read_data (ap_read_data)
  );

  hsd_chstore u_chstore (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_claim           (claim),
      .i_discard         (discard),
      .i_swap_request    (swap_request),
      .o_swap            (swap),
      .o_claim_bank      (claim_bank),
      .o_active_bank     (active_bank),
      .o_bank_live       (bank_live),
      .o_pairs_written   (pairs_written),
      .o_bank_state      (bank_state),
      .o_active_next     (active_next),
      .o_live_next       (live_next),
      .o_pairs_next      (pairs_next),
      .i_write_valid     (sqr_out_valid),
      .i_write_bank      (sqr_out_tag[TONE_W]),
      .i_write_tone      (sqr_out_tag[TONE_W-1:0]),
      .i_write_record    (sqr_out_record),
      .o_write_backlog   (write_backlog),
      .o_backlog_next    (backlog_next),
      .i_read_enable     (read_enable),
      .i_read_bank       (read_bank),
      .i_read_pair       (read_pair),
      .i_read_enable_next(read_enable_next),
      .i_read_bank_next  (read_bank_next),
      .i_read_pair_next  (read_pair_next),
      .i_result_take     (result_take),
      .i_result_odd      (result_odd),
      .i_freeze          (freeze_ingress),
      .o_record          (record)
  );

  hsd_sqr u_sqr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (sqr_in_valid),
      .i_h       (sqr_in_h),
      .i_nv      (sqr_in_nv),
      .i_tag     (sqr_in_tag),
      .o_valid   (sqr_out_valid),
      .o_record  (sqr_out_record),
      .o_tag     (sqr_out_tag),
      .o_overflow(sqr_out_overflow)
  );

  hsd_rotate u_rotate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_freeze(freeze_rotate),
      .i_valid (job_valid),
      .i_job   (job),
      .o_valid (rotate_valid),
      .o_rows  (rotate_rows),
      .o_side  (rotate_side)
  );

  hsd_tree #(
      .SIDE_W(SIDE_W)
  ) u_tree (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_freeze   (freeze_tree),
      .i_valid    (rotate_valid),
      .i_rows     (rotate_rows),
      .i_side     (rotate_side),
      .o_valid    (tree_valid),
      .o_survivors(tree_survivors),
      .o_side     (tree_side),
      .o_overflow (tree_overflow)
  );

  hsd_llr u_llr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_freeze       (freeze_llr),
      .i_valid        (tree_valid),
      .i_survivors    (tree_survivors),
      .i_side         (llr_side_t'(tree_side)),
      .i_tree_overflow(tree_overflow),
      .o_ap_read      (ap_read),
      .o_ap_read_slot (ap_read_slot),
      .i_ap_read_data (ap_read_data),
      .o_valid        (llr_valid),
      .o_beat         (llr_beat)
  );

  hsd_egress u_egress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_freeze          (freeze_egress),
      .i_valid           (llr_valid),
      .i_beat            (llr_beat),
      .i_tag_valid       (tag_valid),
      .i_tag             (tag),
      .o_llr_tvalid      (o_llr_tvalid),
      .i_llr_tready      (i_llr_tready),
      .o_llr_tdata       (o_llr_tdata),
      .o_llr_tkeep       (o_llr_tkeep),
      .o_llr_tuser       (o_llr_tuser),
      .o_llr_tlast       (o_llr_tlast),
      .o_stall           (stall),
      .o_tone_out        (tone_out),
      .o_saturation      (saturation),
      .o_clip            (clip_out),
      .o_ppdu_tone_out   (ppdu_tone_out),
      .o_symbol_first_out(symbol_first_out),
      .o_symbol_last_out (symbol_last_out)
  );

  hsd_timing u_timing (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stall           (stall),
      .o_stall_r         (stall_r),
      .o_freeze_ingress  (freeze_ingress),
      .o_freeze_rotate   (freeze_rotate),
      .o_freeze_tree     (freeze_tree),
      .o_freeze_llr      (freeze_llr),
      .o_freeze_egress   (freeze_egress),
      .i_tag_valid       (job_valid),
      .i_tag             (job_tag),
      .o_tag_valid       (tag_valid),
      .o_tag             (tag),
      .i_symbol_start    (symbol_start),
      .i_deadline        (deadline),
      .i_symbol_first_out(symbol_first_out),
      .i_symbol_last_out (symbol_last_out),
      .o_deadline_miss   (deadline_miss),
      .o_timer_overflow  (timer_overflow)
  );

  hsd_regs u_regs (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_psel                 (i_psel),
      .i_penable              (i_penable),
      .i_pwrite               (i_pwrite),
      .i_paddr                (i_paddr),
      .i_pwdata               (i_pwdata),
      .i_pstrb                (i_pstrb),
      .i_pprot                (i_pprot),
      .o_prdata               (o_prdata),
      .o_pready               (o_pready),
      .o_pslverr              (o_pslverr),
      .o_irq                  (o_irq),
      .o_gain                 (gain),
      .o_clip                 (clip),
      .o_deadline             (deadline),
      .o_ap_enable            (ap_enable),
      .o_ap_enable_shadow     (ap_enable_shadow),
      .o_ap_gain              (ap_gain),
      .o_commit_pending       (commit_pending),
      .o_commit_pending_next  (commit_pending_next),
      .o_ap_enable_next       (ap_enable_next),
      .o_ap_enable_shadow_next(ap_enable_shadow_next),
      .o_ap_wait              (ap_wait),
      .o_ap_wait_shadow       (ap_wait_shadow),
      .o_ap_arm               (ap_arm),
      .i_ap_flushing          (ap_flushing),
      .i_ru_read_enable       (ru_read_enable),
      .i_ru_read_address      (ru_read_address),
      .o_ru_read_data         (ru_read_data),
      .o_ru_head              (ru_head),
      .o_ru_copy_valid        (ru_copy_valid),
      .i_bank_state           (bank_state),
      .i_active_bank          (active_bank),
      .i_ppdu_start_accept    (ppdu_start_accept),
      .i_symbol_start         (symbol_start),
      .i_channel_set_done     (set_done),
      .i_swap                 (swap_event),
      .i_framing_error_data   (data_framing_error),
      .i_framing_error_channel(channel_framing_error),
      .i_missing_channel      (missing_channel),
      .i_ap_framing_error     (ap_framing_error),
      .i_ap_time_out          (ap_time_out),
      .i_ppdu_tone_out        (ppdu_tone_out),
      .i_tone_out             (tone_out),
      .i_deadline_miss        (deadline_miss),
      .i_timer_overflow       (timer_overflow),
      .i_saturation           (saturation | (sqr_out_valid && sqr_out_overflow)),
      .i_clip                 (clip_out)
  );

`ifndef SYNTHESIS
  localparam int QR_DEPTH = hsd_sqr_pkg::sqr_depth(N_RX, N_STREAM);
  localparam int DETECT_DEPTH = ROTATE_DEPTH + N_LEVEL * LEVEL_DEPTH + LLR_DEPTH;

  // the package's qr depth is exact for the shipped sizes and a bound for the reduced ones
  initial begin
`ifdef HSD_REDUCED_BUILD
    assert (QR_DEPTH <= SQR_DEPTH)
    else $fatal(1, "qr depth %0d exceeds SQR_DEPTH %0d", QR_DEPTH, SQR_DEPTH);
`else
    assert (QR_DEPTH == SQR_DEPTH)
    else $fatal(1, "qr depth %0d differs from SQR_DEPTH %0d", QR_DEPTH, SQR_DEPTH);
`endif
  end

  /* verilator lint_off TICKCOUNT */
  property p_qr_tag;
    @(posedge i_clk) disable iff (!i_rst_n) sqr_in_valid |-> ##QR_DEPTH sqr_out_valid && sqr_out_tag == $past(
        sqr_in_tag, QR_DEPTH
    );
  endproperty
  /* verilator lint_on TICKCOUNT */
  a_qr_tag :
  assert property (p_qr_tag);

  // 12-bit channels never saturate in the qr
  property p_qr_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) sqr_out_valid |-> !sqr_out_overflow;
  endproperty
  a_qr_no_overflow :
  assert property (p_qr_no_overflow);

  property p_freeze_copies_agree;
    @(posedge i_clk) disable iff (!i_rst_n) freeze_ingress == freeze_rotate && freeze_llr == freeze_rotate &&
        freeze_egress == freeze_rotate && freeze_tree == {N_LEVEL{freeze_rotate}};
  endproperty
  a_freeze_copies_agree :
  assert property (p_freeze_copies_agree);

  // jobs advance through rotate, tree and llr on every unfrozen cycle
  logic [DETECT_DEPTH-1:0] detect_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detect_valid_r <= '0;
    end else if (!freeze_rotate) begin
      detect_valid_r <= {detect_valid_r[DETECT_DEPTH-2:0], job_valid};
    end
  end

  property p_detect_latency;
    @(posedge i_clk) disable iff (!i_rst_n) llr_valid == detect_valid_r[DETECT_DEPTH-1];
  endproperty
  a_detect_latency :
  assert property (p_detect_latency);
`endif

endmodule
