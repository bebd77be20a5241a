module hsd_ingress_front
  import hsd_pkg::*;
  import hsd_ingress_pkg::*;
#(
    parameter  int TONE_COUNT = hsd_pkg::N_TONE,
    localparam int PAIR_W     = $clog2(TONE_COUNT / 2)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_freeze,

    // the tone that leaves the data slice, with its a priori bytes, its tag and event flags stay behind
    input logic                         i_leave,
    // verilator lint_off UNUSEDSIGNAL
    input tone_entry_t                  i_tone,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [AP_TDATA_W-1:0] i_ap_bytes,

    // channel-store read, now and one cycle ahead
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
    output logic                     o_ru_read_enable,
    output logic      [RU_IDX_W-1:0] o_ru_read_address,
    input  ru_entry_t                i_ru_read_data,
    input  ru_entry_t [         1:0] i_ru_head,
    input  logic                     i_ru_copy_valid,
    input  logic      [  GAIN_W-1:0] i_gain,
    input  logic      [  CLIP_W-1:0] i_clip,
    input  logic      [GAIN_A_W-1:0] i_ap_gain,

    // a priori buffer write
    output logic                  o_ap_write,
    output logic [ AP_SLOT_W-1:0] o_ap_write_slot,
    output logic [AP_TDATA_W-1:0] o_ap_write_data,

    // boundary
    output logic      o_job_valid,
    output tone_job_t o_job,
    output tone_tag_t o_tag
);

  typedef struct packed {
    logic [N_RX-1:0][CPLX_W-1:0] y;
    logic [TONE_W-1:0]           tone;
    logic                        skip;
    logic                        start;
    logic                        ppdu;
    logic                        last_tone;
    logic [SYMCNT_W-1:0]         symbol;
    logic [PHASE_W-1:0]          phase;
    logic [SLOPE_W-1:0]          slope;
    logic                        bank;
    logic                        channel;
    logic [GAIN_W-1:0]           gain;
    logic [CLIP_W-1:0]           clip;
    logic                        copy_valid;
    ru_entry_t                   ru_entry;
    logic [RU_IDX_W-1:0]         ru_index;
    logic [AP_TDATA_W-1:0]       ap_llr;
    logic [GAIN_A_W-1:0]         ap_gain;
    logic [AP_SLOT_W-1:0]        ap_slot;
  } front_t;

  logic [AP_SLOT_W-1:0] slot_r;
  logic [3:1] valid_r;
  front_t s1_r;
  front_t s2_r;
  // the bank of the last front stage and unused entry fields are read by other stages only
  // verilator lint_off UNUSEDSIGNAL
  front_t s3_r;
  front_t s1_nxt;
  ru_entry_t ru_used;
  // verilator lint_on UNUSEDSIGNAL
  ru_entry_t ru_entry;
  logic [RU_IDX_W-1:0] ru_index;
  logic [N_STREAM-1:0] lane_valid;
  logic job_valid_r;
  tone_job_t job_r;
  tone_tag_t tag_r;

  // every tone that leaves takes the next slot of the a priori buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (i_leave) begin
      slot_r <= slot_r + 1'b1;
    end
  end

  always_comb begin
    s1_nxt.y = i_tone.y;
    s1_nxt.tone = i_tone.tone;
    s1_nxt.skip = i_tone.skip;
    s1_nxt.start = i_tone.start;
    s1_nxt.ppdu = i_tone.ppdu;
    s1_nxt.last_tone = i_tone.last_tone;
    s1_nxt.symbol = i_tone.symbol;
    s1_nxt.phase = i_tone.phase;
    s1_nxt.slope = i_tone.slope;
    s1_nxt.bank = i_tone.bank;
    s1_nxt.channel = i_tone.channel;
    s1_nxt.gain = '0;
    s1_nxt.clip = '0;
    s1_nxt.copy_valid = 1'b0;
    s1_nxt.ru_entry = '0;
    s1_nxt.ru_index = '0;
    s1_nxt.ap_llr = i_ap_bytes;
    s1_nxt.ap_gain = '0;
    s1_nxt.ap_slot = slot_r;
  end

  // front stages never freeze
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:1], i_leave};
    end
  end

  // a commit lands at the end of the ppdu-start cycle, so active values and the ru walk are taken one cycle later
  always_ff @(posedge i_clk) begin
    if (i_leave) begin
      s1_r <= s1_nxt;
    end
    s2_r            <= s1_r;
    s2_r.gain       <= i_gain;
    s2_r.clip       <= i_clip;
    s2_r.copy_valid <= i_ru_copy_valid;
    s2_r.ru_entry   <= ru_entry;
    s2_r.ru_index   <= ru_index;
    s2_r.ap_gain    <= i_ap_gain;
    s3_r            <= s2_r;
  end

  // The a priori bits of every tone, zero when not joined, are written one cycle after it leaves. The write is
  // gated by reset because the stage's valid bit holds any value before the first reset edge.
  assign o_ap_write = valid_r[1] && i_rst_n;
  assign o_ap_write_slot = s1_r.ap_slot;
  assign o_ap_write_data = s1_r.ap_llr;

  // channel-store read of the pair, the odd tone uses the held half
  assign o_read_enable = valid_r[2] && s2_r.channel && !s2_r.tone[0];
  assign o_read_bank = s2_r.bank;
  assign o_read_pair = s2_r.tone[PAIR_W:1];
  assign o_result_take = valid_r[3] && s3_r.channel;
  assign o_result_odd = s3_r.tone[0];

  // the same read from stage 1, for the store's macro control registers
  assign o_read_enable_next = valid_r[1] && s1_r.channel && !s1_r.tone[0];
  assign o_read_bank_next = s1_r.bank;
  assign o_read_pair_next = s1_r.tone[PAIR_W:1];

  hsd_ru_walk u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (valid_r[1]),
      .i_start          (s1_r.start),
      .i_tone           (s1_r.tone),
      .i_copy_valid     (i_ru_copy_valid),
      .i_head           (i_ru_head),
      .o_ru_read_enable (o_ru_read_enable),
      .o_ru_read_address(o_ru_read_address),
      .i_ru_read_data   (i_ru_read_data),
      .o_entry          (ru_entry),
      .o_index          (ru_index)
  );

  // lanes of the entry
  assign ru_used = s3_r.copy_valid ? s3_r.ru_entry : '0;

  always_comb begin
    for (int lane = 0; lane < N_STREAM; lane++) begin
      lane_valid[lane] = !s3_r.skip && ru_used.active && lane <= int'(ru_used.streams_minus_one);
    end
  end

  // boundary, the first frozen stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (!i_freeze) begin
      job_valid_r <= valid_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      job_r.ap_slot           <= s3_r.ap_slot;
      job_r.ap_gain           <= s3_r.ap_gain;
      job_r.ap_llr            <= s3_r.ap_llr;
      job_r.record            <= '0;
      job_r.no_channel        <= !s3_r.channel;
      job_r.clip              <= s3_r.clip;
      job_r.gain              <= s3_r.gain;
      job_r.lane_valid        <= lane_valid;
      job_r.streams_minus_one <= ru_used.streams_minus_one;
      job_r.modulation        <= ru_used.modulation;
      job_r.slope             <= s3_r.slope;
      job_r.phase             <= s3_r.phase;
      job_r.tone              <= s3_r.tone;
      job_r.y                 <= s3_r.y;

      tag_r.no_channel        <= !s3_r.channel;
      tag_r.ppdu_start        <= s3_r.ppdu;
      tag_r.ru_index          <= s3_r.copy_valid ? s3_r.ru_index : '0;
      tag_r.lane_valid        <= lane_valid;
      tag_r.user              <= ru_used.user;
      tag_r.symbol            <= s3_r.symbol;
      tag_r.tone              <= s3_r.tone;
      tag_r.last_tone         <= s3_r.last_tone;
      tag_r.skip              <= s3_r.skip;
    end
  end

  // the record part of the boundary is the store's result register
  always_comb begin
    o_job = job_r;
    o_job.record = i_record;
  end

  assign o_job_valid = job_valid_r;
  assign o_tag = tag_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_freeze |-> !valid_r[3])
  else $error("hsd_ingress_front: tone %0d reached the boundary in a frozen cycle", s3_r.tone);

  assert property (o_ap_write |-> o_ap_write_slot == slot_r - 1'b1)
  else $error("hsd_ingress_front: a priori write out of step with the slot count");

  assert property (o_read_enable |=> o_result_take && !o_result_odd)
  else $error("hsd_ingress_front: read result without its tone");

  assert property (i_leave |=> valid_r[1] && s1_r.tone == $past(i_tone.tone) && s1_r.ap_llr == $past(i_ap_bytes))
  else $error("hsd_ingress_front: tone lost on its way into the first stage");

  cover property (o_read_enable && $past(o_read_enable, 2));
`endif

endmodule
