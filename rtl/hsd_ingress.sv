module hsd_ingress
  import hsd_pkg::*;
#(
    parameter  int TONE_COUNT = hsd_pkg::N_TONE,
    localparam int PAIR_W     = $clog2(TONE_COUNT / 2),
    localparam int COUNT_W    = $clog2(TONE_COUNT / 2 + 1)
) (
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

    // qr input
    output logic                            o_sqr_valid,
    output logic [N_RX*N_STREAM*CPLX_W-1:0] o_sqr_h,
    output logic [                NV_W-1:0] o_sqr_nv,
    output logic [           SQR_TAG_W-1:0] o_sqr_tag,

    // channel store
    output logic                              o_claim,
    output logic    [       1:0]              o_discard,
    output logic                              o_swap_request,
    input  logic                              i_swap,
    input  logic                              i_claim_bank,
    input  logic                              i_active_bank,
    input  logic    [       1:0]              i_bank_live,
    input  logic    [       1:0][COUNT_W-1:0] i_pairs_written,
    input  logic                              i_write_backlog,
    input  logic                              i_active_next,
    input  logic    [       1:0]              i_live_next,
    input  logic    [       1:0][COUNT_W-1:0] i_pairs_next,
    input  logic                              i_backlog_next,
    output logic                              o_read_enable,
    output logic                              o_read_bank,
    output logic    [PAIR_W-1:0]              o_read_pair,
    output logic                              o_read_enable_next,
    output logic                              o_read_bank_next,
    output logic    [PAIR_W-1:0]              o_read_pair_next,
    output logic                              o_result_take,
    output logic                              o_result_odd,
    input  record_t                           i_record,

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

    // flow control
    input logic i_stall,
    input logic i_stall_r,
    input logic i_freeze,

    // boundary
    output logic      o_job_valid,
    output tone_job_t o_job,
    output tone_tag_t o_tag,

    // events and status, data events in the cycle the tone leaves the data slice
    output logic o_symbol_start,
    output logic o_ppdu_start_accept,
    output logic o_swap_event,
    output logic o_data_framing_error,
    output logic o_channel_framing_error,
    output logic o_set_done,
    output logic o_missing_channel,
    output logic o_ap_framing_error,
    output logic o_ap_time_out,

    // a priori buffer write
    output logic                  o_ap_write,
    output logic [ AP_SLOT_W-1:0] o_ap_write_slot,
    output logic [AP_TDATA_W-1:0] o_ap_write_data
);

  logic swap_accept;
  logic hold;

  hsd_ingress_channel #(
      .TONE_COUNT(TONE_COUNT)
  ) u_channel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ch_tvalid    (i_ch_tvalid),
      .o_ch_tready    (o_ch_tready),
      .i_ch_tdata     (i_ch_tdata),
      .i_ch_tuser     (i_ch_tuser),
      .i_ch_tlast     (i_ch_tlast),
      .i_swap_accept  (swap_accept),
      .i_hold         (hold),
      .i_claim_bank   (i_claim_bank),
      .o_claim        (o_claim),
      .o_discard      (o_discard),
      .o_framing_error(o_channel_framing_error),
      .o_set_done     (o_set_done),
      .o_sqr_valid    (o_sqr_valid),
      .o_sqr_h        (o_sqr_h),
      .o_sqr_nv       (o_sqr_nv),
      .o_sqr_tag      (o_sqr_tag)
  );

  hsd_ingress_data #(
      .TONE_COUNT(TONE_COUNT)
  ) u_data (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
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
      .i_stall                (i_stall),
      .i_stall_r              (i_stall_r),
      .i_freeze               (i_freeze),
      .i_active_bank          (i_active_bank),
      .i_bank_live            (i_bank_live),
      .i_pairs_written        (i_pairs_written),
      .i_write_backlog        (i_write_backlog),
      .i_active_next          (i_active_next),
      .i_live_next            (i_live_next),
      .i_pairs_next           (i_pairs_next),
      .i_backlog_next         (i_backlog_next),
      .o_hold                 (hold),
      .o_swap_request         (o_swap_request),
      .o_swap_accept          (swap_accept),
      .o_read_enable          (o_read_enable),
      .o_read_bank            (o_read_bank),
      .o_read_pair            (o_read_pair),
      .o_read_enable_next     (o_read_enable_next),
      .o_read_bank_next       (o_read_bank_next),
      .o_read_pair_next       (o_read_pair_next),
      .o_result_take          (o_result_take),
      .o_result_odd           (o_result_odd),
      .i_record               (i_record),
      .o_ru_read_enable       (o_ru_read_enable),
      .o_ru_read_address      (o_ru_read_address),
      .i_ru_read_data         (i_ru_read_data),
      .i_ru_head              (i_ru_head),
      .i_ru_copy_valid        (i_ru_copy_valid),
      .i_gain                 (i_gain),
      .i_clip                 (i_clip),
      .i_ap_enable            (i_ap_enable),
      .i_ap_enable_shadow     (i_ap_enable_shadow),
      .i_ap_gain              (i_ap_gain),
      .i_commit_pending       (i_commit_pending),
      .i_ap_enable_next       (i_ap_enable_next),
      .i_ap_enable_shadow_next(i_ap_enable_shadow_next),
      .i_commit_pending_next  (i_commit_pending_next),
      .i_ap_wait              (i_ap_wait),
      .i_ap_wait_shadow       (i_ap_wait_shadow),
      .i_ap_arm               (i_ap_arm),
      .o_ap_flushing          (o_ap_flushing),
      .o_symbol_start         (o_symbol_start),
      .o_ppdu_start_accept    (o_ppdu_start_accept),
      .o_swap_event           (o_swap_event),
      .o_framing_error        (o_data_framing_error),
      .o_missing_channel      (o_missing_channel),
      .o_ap_framing_error     (o_ap_framing_error),
      .o_ap_time_out          (o_ap_time_out),
      .o_ap_write             (o_ap_write),
      .o_ap_write_slot        (o_ap_write_slot),
      .o_ap_write_data        (o_ap_write_data),
      .o_job_valid            (o_job_valid),
      .o_job                  (o_job),
      .o_tag                  (o_tag)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (swap_accept == i_swap)
  else $error("hsd_ingress: data side and store disagree on a swap");
`endif

endmodule
