module hsd_ingress
  import hsd_pkg::*;
#(
    parameter  int TONE_COUNT = hsd_pkg::N_TONE,
    localparam int SQR_TAG_W  = TONE_W + 1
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

    // qr
    output logic                               o_sqr_valid,
    output logic    [N_RX*N_STREAM*CPLX_W-1:0] o_sqr_h,
    output logic    [                NV_W-1:0] o_sqr_nv,
    output logic    [           SQR_TAG_W-1:0] o_sqr_tag,
    input  logic                               i_sqr_valid,
    input  record_t                            i_sqr_record,
    input  logic    [           SQR_TAG_W-1:0] i_sqr_tag,

    // registers
    output logic                     o_ru_read_enable,
    output logic      [RU_IDX_W-1:0] o_ru_read_address,
    input  ru_entry_t                i_ru_read_data,
    input  logic                     i_ru_copy_valid,
    input  logic      [  GAIN_W-1:0] i_gain,
    input  logic      [  CLIP_W-1:0] i_clip,

    // flow control
    input logic i_stall_r,
    input logic i_freeze,

    // boundary
    output logic      o_job_valid,
    output tone_job_t o_job,
    output tone_tag_t o_tag,

    // events and status
    output logic            o_symbol_start,
    output logic            o_ppdu_start_accept,
    output logic            o_data_framing_error,
    output logic            o_channel_framing_error,
    output logic            o_set_done,
    output logic            o_swap,
    output logic            o_missing_channel,
    output logic [1:0][2:0] o_bank_state,
    output logic            o_active_bank
);

  localparam int PAIR_W = $clog2(TONE_COUNT / 2);
  localparam int COUNT_W = $clog2(TONE_COUNT / 2 + 1);

  logic claim;
  logic [1:0] discard;
  logic claim_bank;
  logic swap_request;
  logic swap_accept;
  logic swap_ready;
  logic [1:0] bank_live;
  logic [1:0][COUNT_W-1:0] pairs_written;
  logic write_backlog;
  logic read_enable;
  logic read_bank;
  logic [PAIR_W-1:0] read_pair;
  logic result_take;
  logic result_odd;
  record_t record;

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
      .i_claim_bank   (claim_bank),
      .o_claim        (claim),
      .o_discard      (discard),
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
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_data_tvalid      (i_data_tvalid),
      .o_data_tready      (o_data_tready),
      .i_data_tdata       (i_data_tdata),
      .i_data_tuser       (i_data_tuser),
      .i_data_tlast       (i_data_tlast),
      .i_stall_r          (i_stall_r),
      .i_freeze           (i_freeze),
      .i_active_bank      (o_active_bank),
      .i_bank_live        (bank_live),
      .i_pairs_written    (pairs_written),
      .i_swap_ready       (swap_ready),
      .i_write_backlog    (write_backlog),
      .o_swap_request     (swap_request),
      .o_swap_accept      (swap_accept),
      .o_read_enable      (read_enable),
      .o_read_bank        (read_bank),
      .o_read_pair        (read_pair),
      .o_result_take      (result_take),
      .o_result_odd       (result_odd),
      .i_record           (record),
      .o_ru_read_enable   (o_ru_read_enable),
      .o_ru_read_address  (o_ru_read_address),
      .i_ru_read_data     (i_ru_read_data),
      .i_ru_copy_valid    (i_ru_copy_valid),
      .i_gain             (i_gain),
      .i_clip             (i_clip),
      .o_symbol_start     (o_symbol_start),
      .o_ppdu_start_accept(o_ppdu_start_accept),
      .o_framing_error    (o_data_framing_error),
      .o_missing_channel  (o_missing_channel),
      .o_job_valid        (o_job_valid),
      .o_job              (o_job),
      .o_tag              (o_tag)
  );

  hsd_chstore #(
      .TONE_COUNT(TONE_COUNT)
  ) u_store (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_claim        (claim),
      .i_discard      (discard),
      .i_swap_request (swap_request),
      .o_swap         (o_swap),
      .o_swap_ready   (swap_ready),
      .o_claim_bank   (claim_bank),
      .o_active_bank  (o_active_bank),
      .o_bank_live    (bank_live),
      .o_pairs_written(pairs_written),
      .o_bank_state   (o_bank_state),
      .i_write_valid  (i_sqr_valid),
      .i_write_bank   (i_sqr_tag[TONE_W]),
      .i_write_tone   (i_sqr_tag[TONE_W-1:0]),
      .i_write_record (i_sqr_record),
      .o_write_backlog(write_backlog),
      .i_read_enable  (read_enable),
      .i_read_bank    (read_bank),
      .i_read_pair    (read_pair),
      .i_result_take  (result_take),
      .i_result_odd   (result_odd),
      .i_freeze       (i_freeze),
      .o_record       (record)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (swap_accept == o_swap)
  else $error("hsd_ingress: data side and store disagree on a swap");
`endif

endmodule
