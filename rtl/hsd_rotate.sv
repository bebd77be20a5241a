module hsd_rotate
  import hsd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_freeze,
    input  logic                     i_valid,
    input  tone_job_t                i_job,
    output logic                     o_valid,
    output level_row_t [N_LEVEL-1:0] o_rows,
    output llr_side_t                o_side
);

  // angle accumulator
  localparam int ANGLE_W = 24;
  localparam int ANGLE_INDEX_W = 12;
  localparam int QUARTER_W = ANGLE_INDEX_W - 2;
  localparam int PHASE_SHIFT = ANGLE_W - PHASE_W;

  // derotation
  localparam int TRIG_W = 16;
  localparam int TRIG_MAG_W = TRIG_W - 1;
  localparam int TRIG_FRAC = 14;
  localparam int DEROT_PRODUCT_W = SAMPLE_W + TRIG_W;
  localparam int DEROT_SUM_W = DEROT_PRODUCT_W + 1;
  localparam int DEROT_SHIFT = TRIG_FRAC - D_FRAC;
  localparam int DEROT_ROUND_W = DEROT_SUM_W - DEROT_SHIFT;
  localparam int YD_W = 18;

  // q^h y
  localparam int QY_PRODUCT_W = Q_W + YD_W;
  localparam int QY_TERM_W = QY_PRODUCT_W + 1;
  localparam int HALF_RX = (N_RX + 1) / 2;
  localparam int QY_PAIR_W = QY_TERM_W + 1;
  localparam int Z_SUM_W = QY_TERM_W + $clog2(N_RX);
  localparam int Z_ROUND_W = Z_SUM_W - Q_FRAC;

  // column scaling
  localparam int REFF_SHIFT = KMOD_FRAC + R_FRAC - D_FRAC;
  localparam int DIAG_PRODUCT_W = R_W + KMOD_W;
  localparam int OFF_PRODUCT_W = R_W + KMOD_W + 1;
  localparam int INV_PRODUCT_W = RECIP_MANT_W + IKMOD_W;
  localparam int INV_EXP_BIAS = IKMOD_FRAC + D_FRAC + RECIP_MANT_W;
  localparam int INV_EXP_W = INVR_EXP_W + 2;
  localparam int INV_EXP_MAX = 2 ** INVR_EXP_W - 1;
  localparam int LENGTH_W = 6;

  // llr scale
  localparam int SCALE_PRODUCT_W = GAIN_W + RECIP_MANT_W;
  localparam int SCALE_EXP_OFFSET = 32 - LLR_SCALE_BIAS;

  // stages holding each result
  localparam int SETUP_STAGE = 8;
  localparam int REFF_STAGE = 10;
  localparam int Z_STAGE = 12;
  localparam int SETUP_DELAY = Z_STAGE - SETUP_STAGE + 1;
  localparam int REFF_DELAY = Z_STAGE - REFF_STAGE + 1;
  localparam int OUT_PAD = ROTATE_DEPTH - Z_STAGE;
  localparam int Y_DELAY = 4;
  localparam int LATE_DELAY = SETUP_STAGE - 1;
  localparam int OVF_Y_DELAY = 5;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } sample_t;

  typedef struct packed {
    logic signed [YD_W-1:0] im;
    logic signed [YD_W-1:0] re;
  } derotated_t;

  // record and configuration fields used after the derotation
  typedef struct packed {
    record_t             record;
    logic                no_channel;
    logic [CLIP_W-1:0]   clip;
    logic [GAIN_W-1:0]   gain;
    logic [N_STREAM-1:0] lane_valid;
    logic [1:0]          streams_minus_one;
    mod_e [N_STREAM-1:0] modulation;
  } late_t;

  typedef struct packed {
    level_row_t [N_LEVEL-1:0] rows;
    llr_side_t                side;
  } result_t;

  function automatic logic [LENGTH_W-1:0] bit_length(input logic [31:0] value);
    logic [LENGTH_W-1:0] length;
    length = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) length = LENGTH_W'(b + 1);
    end
    return length;
  endfunction

  logic                                                  enable;
  logic        [   ROTATE_DEPTH-1:0]                     valid_r;

  logic signed [         TONE_W-1:0]                     tone_offset;
  logic signed [        ANGLE_W-1:0]                     angle_product_nxt;
  logic        [        ANGLE_W-1:0]                     angle_product_r;
  logic        [        PHASE_W-1:0]                     phase_r;
  logic        [  ANGLE_INDEX_W-1:0]                     angle_index_nxt;
  logic        [  ANGLE_INDEX_W-1:0]                     angle_index_r;
  logic        [     TRIG_MAG_W-1:0]                     table_cos;
  logic        [     TRIG_MAG_W-1:0]                     table_sin;
  logic        [     TRIG_MAG_W-1:0]                     table_cos_r;
  logic        [     TRIG_MAG_W-1:0]                     table_sin_r;
  logic        [                1:0]                     quadrant_r;
  logic signed [         TRIG_W-1:0]                     cos_nxt;
  logic signed [         TRIG_W-1:0]                     sin_nxt;
  logic signed [         TRIG_W-1:0]                     cos_r;
  logic signed [         TRIG_W-1:0]                     sin_r;

  sample_t     [           N_RX-1:0]                     y_pipe_r          [    Y_DELAY];
  logic signed [DEROT_PRODUCT_W-1:0]                     derot_product_nxt [       N_RX] [      4];
  logic signed [DEROT_PRODUCT_W-1:0]                     derot_product_r   [       N_RX] [      4];
  logic signed [    DEROT_SUM_W-1:0]                     derot_sum_nxt     [       N_RX] [      2];
  logic signed [    DEROT_SUM_W-1:0]                     derot_sum_r       [       N_RX] [      2];
  derotated_t  [           N_RX-1:0]                     yd_nxt;
  derotated_t  [           N_RX-1:0]                     yd_r;
  logic                                                  overflow_y_nxt;
  logic        [    OVF_Y_DELAY-1:0]                     overflow_y_r;

  late_t                                                 late_pipe_r       [ LATE_DELAY];
  late_t                                                 late;
  logic signed [   QY_PRODUCT_W-1:0]                     qy_product_nxt    [   N_STREAM] [   N_RX] [4];
  logic signed [   QY_PRODUCT_W-1:0]                     qy_product_r      [   N_STREAM] [   N_RX] [4];
  logic signed [      QY_TERM_W-1:0]                     qy_term_nxt       [   N_STREAM] [   N_RX] [2];
  logic signed [      QY_TERM_W-1:0]                     qy_term_r         [   N_STREAM] [   N_RX] [2];
  logic signed [      QY_PAIR_W-1:0]                     qy_pair_nxt       [   N_STREAM] [HALF_RX] [2];
  logic signed [      QY_PAIR_W-1:0]                     qy_pair_r         [   N_STREAM] [HALF_RX] [2];
  logic signed [        Z_SUM_W-1:0]                     z_sum_nxt         [   N_STREAM] [      2];
  logic signed [        Z_SUM_W-1:0]                     z_sum_r           [   N_STREAM] [      2];
  z_cplx_t     [       N_STREAM-1:0]                     z_nxt;
  z_cplx_t     [       N_STREAM-1:0]                     z_r;
  logic                                                  overflow_nxt;
  logic                                                  overflow_r;

  logic        [       N_STREAM-1:0][        PERM_W-1:0] column_stream;
  logic        [       N_STREAM-1:0][        KMOD_W-1:0] kmod_nxt;
  logic        [       N_STREAM-1:0][        KMOD_W-1:0] kmod_r;
  logic        [       N_STREAM-1:0][       IKMOD_W-1:0] ikmod_nxt;
  logic        [       N_STREAM-1:0][       IKMOD_W-1:0] ikmod_r;
  level_cfg_t  [        N_LEVEL-1:0]                     cfg_nxt;
  level_cfg_t  [        N_LEVEL-1:0]                     cfg_r             [SETUP_DELAY];
  logic        [SCALE_PRODUCT_W-1:0]                     scale_product_r;
  logic        [SCALE_PRODUCT_W-1:0]                     scale_value_r;
  logic        [       LENGTH_W-1:0]                     scale_length_r;
  logic        [    RECIP_EXP_W-1:0]                     noise_exp_r       [          2];
  llr_scale_t                                            scale_nxt;
  llr_scale_t                                            scale_r           [ REFF_DELAY];
  logic        [       N_STREAM-1:0][           R_W-1:0] r_diag_r;
  r_cplx_t     [      N_OFFDIAG-1:0]                     r_offdiag_r;
  recip_t      [       N_STREAM-1:0]                     inv_r_diag_r;
  logic        [       N_STREAM-1:0][DIAG_PRODUCT_W-1:0] diag_product_nxt;
  logic        [       N_STREAM-1:0][DIAG_PRODUCT_W-1:0] diag_product_r;
  logic signed [  OFF_PRODUCT_W-1:0]                     off_product_nxt   [  N_OFFDIAG] [      2];
  logic signed [  OFF_PRODUCT_W-1:0]                     off_product_r     [  N_OFFDIAG] [      2];
  logic        [       N_STREAM-1:0][ INV_PRODUCT_W-1:0] inv_product_nxt;
  logic        [       N_STREAM-1:0][ INV_PRODUCT_W-1:0] inv_product_r;
  logic        [       N_STREAM-1:0][ INV_PRODUCT_W-1:0] inv_value_r;
  logic        [       N_STREAM-1:0][      LENGTH_W-1:0] inv_length_r;
  logic        [       N_STREAM-1:0][   RECIP_EXP_W-1:0] inv_exp_r         [          2];
  logic        [       N_STREAM-1:0][        REFF_W-1:0] reff_diag_nxt;
  reff_cplx_t  [      N_OFFDIAG-1:0]                     reff_off_nxt;
  logic        [       N_STREAM-1:0][        REFF_W-1:0] reff_diag_r       [ REFF_DELAY];
  reff_cplx_t  [      N_OFFDIAG-1:0]                     reff_off_r        [ REFF_DELAY];
  logic        [       N_STREAM-1:0][  RECIP_MANT_W-1:0] inv_mant_nxt;
  logic signed [      INV_EXP_W-1:0]                     inv_exp_nxt       [   N_STREAM];
  logic        [       N_STREAM-1:0][  RECIP_MANT_W-1:0] inv_mant_r;
  logic signed [      INV_EXP_W-1:0]                     inv_exp_raw_r     [   N_STREAM];
  inv_reff_t   [       N_STREAM-1:0]                     inv_reff_nxt;
  inv_reff_t   [       N_STREAM-1:0]                     inv_reff_r;
  logic                                                  overflow_inv_nxt;
  logic                                                  overflow_inv_r;
  logic        [         CLIP_W-1:0]                     clip_r            [SETUP_DELAY];
  logic        [       N_STREAM-1:0]                     lane_valid_r      [SETUP_DELAY];
  logic                                                  no_channel_r      [SETUP_DELAY];

  result_t                                               result_nxt;
  result_t                                               result_r          [    OUT_PAD];

  assign enable = !i_freeze;

  // valid line, the only reset state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (enable) begin
      valid_r <= {valid_r[ROTATE_DEPTH-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[ROTATE_DEPTH-1];

  // stage 1: slope times signed tone index, only the low angle bits are kept
  assign tone_offset = {~i_job.tone[TONE_W-1], i_job.tone[TONE_W-2:0]};
  assign angle_product_nxt = i_job.slope * tone_offset;

  always_ff @(posedge i_clk) begin
    if (enable) begin
      angle_product_r <= angle_product_nxt;
      phase_r <= i_job.phase;
    end
  end

  // stage 2: angle index
  assign angle_index_nxt = ANGLE_INDEX_W'(({phase_r, PHASE_SHIFT'(0)} + angle_product_r) >> (ANGLE_W - ANGLE_INDEX_W));

  always_ff @(posedge i_clk) begin
    if (enable) begin
      angle_index_r <= angle_index_nxt;
    end
  end

  // stage 3: quarter-wave table
  hsd_sincos_table u_table (
      .i_index(angle_index_r[QUARTER_W-1:0]),
      .o_cos  (table_cos),
      .o_sin  (table_sin)
  );

  always_ff @(posedge i_clk) begin
    if (enable) begin
      table_cos_r <= table_cos;
      table_sin_r <= table_sin;
      quadrant_r  <= angle_index_r[ANGLE_INDEX_W-1:QUARTER_W];
    end
  end

  // stage 4: quadrant fold
  always_comb begin
    case (quadrant_r)
      2'd0: begin
        cos_nxt = TRIG_W'(table_cos_r);
        sin_nxt = TRIG_W'(table_sin_r);
      end
      2'd1: begin
        cos_nxt = -TRIG_W'(table_sin_r);
        sin_nxt = TRIG_W'(table_cos_r);
      end
      2'd2: begin
        cos_nxt = -TRIG_W'(table_cos_r);
        sin_nxt = -TRIG_W'(table_sin_r);
      end
      default: begin
        cos_nxt = TRIG_W'(table_sin_r);
        sin_nxt = -TRIG_W'(table_cos_r);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      cos_r <= cos_nxt;
      sin_r <= sin_nxt;
    end
  end

  // samples wait for the angle
  always_ff @(posedge i_clk) begin
    if (enable) begin
      y_pipe_r[0] <= i_job.y;
      for (int s = 1; s < Y_DELAY; s++) begin
        y_pipe_r[s] <= y_pipe_r[s-1];
      end
    end
  end

  // stage 5: derotation products
  always_comb begin
    for (int r = 0; r < N_RX; r++) begin
      derot_product_nxt[r][0] = y_pipe_r[Y_DELAY-1][r].re * cos_r;
      derot_product_nxt[r][1] = y_pipe_r[Y_DELAY-1][r].im * sin_r;
      derot_product_nxt[r][2] = y_pipe_r[Y_DELAY-1][r].im * cos_r;
      derot_product_nxt[r][3] = y_pipe_r[Y_DELAY-1][r].re * sin_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      derot_product_r <= derot_product_nxt;
    end
  end

  // stage 6: derotation sums
  always_comb begin
    for (int r = 0; r < N_RX; r++) begin
      derot_sum_nxt[r][0] = DEROT_SUM_W'(derot_product_r[r][0]) + DEROT_SUM_W'(derot_product_r[r][1]);
      derot_sum_nxt[r][1] = DEROT_SUM_W'(derot_product_r[r][2]) - DEROT_SUM_W'(derot_product_r[r][3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      derot_sum_r <= derot_sum_nxt;
    end
  end

  // stage 7: round and saturate y'
  always_comb begin
    logic signed [DEROT_ROUND_W-1:0] rounded;
    logic signed [YD_W-1:0] part[2];
    overflow_y_nxt = 1'b0;
    for (int r = 0; r < N_RX; r++) begin
      for (int p = 0; p < 2; p++) begin
        rounded = DEROT_ROUND_W'((derot_sum_r[r][p] + DEROT_SUM_W'(2 ** (DEROT_SHIFT - 1))) >>> DEROT_SHIFT);
        if (rounded > DEROT_ROUND_W'(2 ** (YD_W - 1) - 1)) begin
          part[p] = {1'b0, {(YD_W - 1) {1'b1}}};
          overflow_y_nxt = 1'b1;
        end else if (rounded < -DEROT_ROUND_W'(2 ** (YD_W - 1))) begin
          part[p] = {1'b1, {(YD_W - 1) {1'b0}}};
          overflow_y_nxt = 1'b1;
        end else begin
          part[p] = YD_W'(rounded);
        end
      end
      yd_nxt[r].re = part[0];
      yd_nxt[r].im = part[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      yd_r <= yd_nxt;
      overflow_y_r <= {overflow_y_r[OVF_Y_DELAY-2:0], overflow_y_nxt};
    end
  end

  // record and configuration wait for y'
  always_ff @(posedge i_clk) begin
    if (enable) begin
      late_pipe_r[0] <= '{
          record: i_job.record,
          no_channel: i_job.no_channel,
          clip: i_job.clip,
          gain: i_job.gain,
          lane_valid: i_job.lane_valid,
          streams_minus_one: i_job.streams_minus_one,
          modulation: i_job.modulation
      };
      for (int s = 1; s < LATE_DELAY; s++) begin
        late_pipe_r[s] <= late_pipe_r[s-1];
      end
    end
  end

  assign late = late_pipe_r[LATE_DELAY-1];

  // stage 8: q^h y products
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      for (int k = 0; k < N_RX; k++) begin
        qy_product_nxt[i][k][0] = late.record.qh[i][k].re * yd_r[k].re;
        qy_product_nxt[i][k][1] = late.record.qh[i][k].im * yd_r[k].im;
        qy_product_nxt[i][k][2] = late.record.qh[i][k].re * yd_r[k].im;
        qy_product_nxt[i][k][3] = late.record.qh[i][k].im * yd_r[k].re;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      qy_product_r <= qy_product_nxt;
    end
  end

  // stage 9: complex terms
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      for (int k = 0; k < N_RX; k++) begin
        qy_term_nxt[i][k][0] = QY_TERM_W'(qy_product_r[i][k][0]) - QY_TERM_W'(qy_product_r[i][k][1]);
        qy_term_nxt[i][k][1] = QY_TERM_W'(qy_product_r[i][k][2]) + QY_TERM_W'(qy_product_r[i][k][3]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      qy_term_r <= qy_term_nxt;
    end
  end

  // stage 10: pairs of receive chains
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      for (int h = 0; h < HALF_RX; h++) begin
        for (int p = 0; p < 2; p++) begin
          qy_pair_nxt[i][h][p] = QY_PAIR_W'(qy_term_r[i][2*h][p]);
          if (2 * h + 1 < N_RX) begin
            qy_pair_nxt[i][h][p] = qy_pair_nxt[i][h][p] + QY_PAIR_W'(qy_term_r[i][2*h+1][p]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      qy_pair_r <= qy_pair_nxt;
    end
  end

  // stage 11: full sums
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      for (int p = 0; p < 2; p++) begin
        z_sum_nxt[i][p] = '0;
        for (int h = 0; h < HALF_RX; h++) begin
          z_sum_nxt[i][p] = z_sum_nxt[i][p] + Z_SUM_W'(qy_pair_r[i][h][p]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      z_sum_r <= z_sum_nxt;
    end
  end

  // stage 12: round and saturate z
  always_comb begin
    logic signed [Z_ROUND_W-1:0] rounded;
    logic signed [Z_W-1:0] part[2];
    overflow_nxt = overflow_y_r[OVF_Y_DELAY-1];
    for (int i = 0; i < N_STREAM; i++) begin
      for (int p = 0; p < 2; p++) begin
        rounded = Z_ROUND_W'((z_sum_r[i][p] + Z_SUM_W'(2 ** (Q_FRAC - 1))) >>> Q_FRAC);
        if (rounded > Z_ROUND_W'(2 ** (Z_W - 1) - 1)) begin
          part[p] = {1'b0, {(Z_W - 1) {1'b1}}};
          overflow_nxt = 1'b1;
        end else if (rounded < -Z_ROUND_W'(2 ** (Z_W - 1))) begin
          part[p] = {1'b1, {(Z_W - 1) {1'b0}}};
          overflow_nxt = 1'b1;
        end else begin
          part[p] = Z_W'(rounded);
        end
      end
      z_nxt[i].re = part[0];
      z_nxt[i].im = part[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      z_r <= z_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  // stage 8, beside the q^h y products: column formats and level configuration
  always_comb begin
    for (int j = 0; j < N_STREAM; j++) begin
      // a tone without a channel has an all-zero permutation, so the identity
      // is used to keep the lane layout of its zero llrs
      column_stream[j] = late.no_channel ? PERM_W'(j) : late.record.perm[j];
      kmod_nxt[j] = KMOD_TABLE[late.modulation[column_stream[j]]];
      ikmod_nxt[j] = IKMOD_TABLE[late.modulation[column_stream[j]]];
    end
    for (int l = 0; l < N_LEVEL; l++) begin
      cfg_nxt[l].stream = column_stream[N_STREAM-1-l/2];
      if (column_stream[N_STREAM-1-l/2] <= late.streams_minus_one) begin
        cfg_nxt[l].bits = bits_per_axis(late.modulation[column_stream[N_STREAM-1-l/2]], 1'(l % 2));
      end else begin
        cfg_nxt[l].bits = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      kmod_r   <= kmod_nxt;
      ikmod_r  <= ikmod_nxt;
      cfg_r[0] <= cfg_nxt;
      for (int s = 1; s < SETUP_DELAY; s++) begin
        cfg_r[s] <= cfg_r[s-1];
      end
      scale_product_r <= late.gain * late.record.inv_noise.mantissa;
      noise_exp_r[0] <= late.record.inv_noise.exponent;
      noise_exp_r[1] <= noise_exp_r[0];
      r_diag_r <= late.record.r_diag;
      r_offdiag_r <= late.record.r_offdiag;
      inv_r_diag_r <= late.record.inv_r_diag;
      clip_r[0] <= late.clip;
      lane_valid_r[0] <= late.lane_valid;
      no_channel_r[0] <= late.no_channel;
      for (int s = 1; s < SETUP_DELAY; s++) begin
        clip_r[s] <= clip_r[s-1];
        lane_valid_r[s] <= lane_valid_r[s-1];
        no_channel_r[s] <= no_channel_r[s-1];
      end
    end
  end

  // stage 9: column scale products
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      diag_product_nxt[i] = r_diag_r[i] * kmod_r[i];
      inv_product_nxt[i]  = inv_r_diag_r[i].mantissa * ikmod_r[i];
      for (int j = i + 1; j < N_STREAM; j++) begin
        off_product_nxt[offdiag_index(i, j)][0] = r_offdiag_r[offdiag_index(i, j)].re * $signed({1'b0, kmod_r[j]});
        off_product_nxt[offdiag_index(i, j)][1] = r_offdiag_r[offdiag_index(i, j)].im * $signed({1'b0, kmod_r[j]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      diag_product_r <= diag_product_nxt;
      off_product_r  <= off_product_nxt;
      inv_product_r  <= inv_product_nxt;
      for (int i = 0; i < N_STREAM; i++) begin
        inv_exp_r[0][i] <= inv_r_diag_r[i].exponent;
      end
      inv_exp_r[1]   <= inv_exp_r[0];
      scale_value_r  <= scale_product_r;
      scale_length_r <= bit_length(32'(scale_product_r));
    end
  end

  // stage 10: scaled r, reciprocal length and llr scale
  always_comb begin
    logic [LENGTH_W-1:0] shift;
    for (int i = 0; i < N_STREAM; i++) begin
      reff_diag_nxt[i] = REFF_W'((DIAG_PRODUCT_W'(2 ** (REFF_SHIFT - 1)) + diag_product_r[i]) >> REFF_SHIFT);
    end
    for (int k = 0; k < N_OFFDIAG; k++) begin
      reff_off_nxt[k].re = REFF_W'((off_product_r[k][0] + OFF_PRODUCT_W'(2 ** (REFF_SHIFT - 1))) >>> REFF_SHIFT);
      reff_off_nxt[k].im = REFF_W'((off_product_r[k][1] + OFF_PRODUCT_W'(2 ** (REFF_SHIFT - 1))) >>> REFF_SHIFT);
    end
    shift = (scale_length_r > LENGTH_W'(LLR_SCALE_MANT_W)) ? scale_length_r - LENGTH_W'(LLR_SCALE_MANT_W) : '0;
    scale_nxt.mantissa = LLR_SCALE_MANT_W'(scale_value_r >> shift);
    if (scale_length_r == '0) begin
      scale_nxt.exponent = '0;
    end else begin
      scale_nxt.exponent = LLR_SCALE_EXP_W'(noise_exp_r[1]) + LLR_SCALE_EXP_W'(SCALE_EXP_OFFSET) -
          LLR_SCALE_EXP_W'(shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      reff_diag_r[0] <= reff_diag_nxt;
      reff_off_r[0] <= reff_off_nxt;
      scale_r[0] <= scale_nxt;
      for (int s = 1; s < REFF_DELAY; s++) begin
        reff_diag_r[s] <= reff_diag_r[s-1];
        reff_off_r[s] <= reff_off_r[s-1];
        scale_r[s] <= scale_r[s-1];
      end
      inv_value_r <= inv_product_r;
      for (int i = 0; i < N_STREAM; i++) begin
        inv_length_r[i] <= bit_length(32'(inv_product_r[i]));
      end
    end
  end

  // stage 11: normalize the reciprocal
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      inv_mant_nxt[i] = RECIP_MANT_W'({inv_value_r[i], RECIP_MANT_W'(0)} >> inv_length_r[i]);
      inv_exp_nxt[i]  = INV_EXP_W'(inv_exp_r[1][i]) + INV_EXP_W'(INV_EXP_BIAS) - INV_EXP_W'(inv_length_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      inv_mant_r <= inv_mant_nxt;
      inv_exp_raw_r <= inv_exp_nxt;
    end
  end

  // stage 12: clamp the reciprocal exponent
  always_comb begin
    overflow_inv_nxt = 1'b0;
    for (int i = 0; i < N_STREAM; i++) begin
      if (inv_exp_raw_r[i] < 0) begin
        inv_reff_nxt[i].exponent = '0;
        inv_reff_nxt[i].mantissa = '1;
        overflow_inv_nxt = 1'b1;
      end else if (inv_exp_raw_r[i] > INV_EXP_W'(INV_EXP_MAX)) begin
        inv_reff_nxt[i].exponent = INVR_EXP_W'(INV_EXP_MAX);
        inv_reff_nxt[i].mantissa = inv_mant_r[i];
        overflow_inv_nxt = 1'b1;
      end else begin
        inv_reff_nxt[i].exponent = INVR_EXP_W'(inv_exp_raw_r[i]);
        inv_reff_nxt[i].mantissa = inv_mant_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      inv_reff_r <= inv_reff_nxt;
      overflow_inv_r <= overflow_inv_nxt;
    end
  end

  // level rows
  always_comb begin
    for (int l = 0; l < N_LEVEL; l++) begin
      result_nxt.rows[l].cfg = cfg_r[SETUP_DELAY-1][l];
      result_nxt.rows[l].z = (l % 2 == 1) ? z_r[N_STREAM-1-l/2].im : z_r[N_STREAM-1-l/2].re;
      result_nxt.rows[l].r_diag = reff_diag_r[REFF_DELAY-1][N_STREAM-1-l/2];
      result_nxt.rows[l].inv_r = inv_reff_r[N_STREAM-1-l/2];
      for (int o = 0; o < N_STREAM - 1; o++) begin
        if (N_STREAM - 1 - l / 2 + o + 1 < N_STREAM) begin
          result_nxt.rows[l].r_off[o] = reff_off_r[REFF_DELAY-1][offdiag_index(N_STREAM-1-l/2, N_STREAM-l/2+o)];
        end else begin
          result_nxt.rows[l].r_off[o] = '0;
        end
      end
    end
    result_nxt.side.overflow = overflow_r || overflow_inv_r;
    result_nxt.side.no_channel = no_channel_r[SETUP_DELAY-1];
    result_nxt.side.lane_valid = lane_valid_r[SETUP_DELAY-1];
    result_nxt.side.clip = clip_r[SETUP_DELAY-1];
    result_nxt.side.scale = scale_r[REFF_DELAY-1];
    result_nxt.side.cfg = cfg_r[SETUP_DELAY-1];
  end

  // output alignment
  always_ff @(posedge i_clk) begin
    if (enable) begin
      result_r[0] <= result_nxt;
      for (int s = 1; s < OUT_PAD; s++) begin
        result_r[s] <= result_r[s-1];
      end
    end
  end

  assign o_rows = result_r[OUT_PAD-1].rows;
  assign o_side = result_r[OUT_PAD-1].side;

`ifndef SYNTHESIS
  initial begin
    assert (OUT_PAD >= 1)
    else $fatal(1, "rotate pipeline deeper than ROTATE_DEPTH");
  end

  property p_known_output;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
        {o_rows, o_side}
    );
  endproperty
  a_known_output :
  assert property (p_known_output);

  property p_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_valid
    );
  endproperty
  a_valid_known :
  assert property (p_valid_known);

  property p_freeze_holds;
    @(posedge i_clk) disable iff (!i_rst_n) i_freeze |=> $stable(
        valid_r
    );
  endproperty
  a_freeze_holds :
  assert property (p_freeze_holds);

  for (genvar l = 0; l < N_LEVEL; l++) begin : g_level_check
    property p_level_bits;
      @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_side.cfg[l].bits <= 3'(BITS_AXIS_MAX);
    endproperty
    a_level_bits :
    assert property (p_level_bits);

    property p_pair_stream;
      @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_side.cfg[l].stream == o_side.cfg[l^1].stream;
    endproperty
    a_pair_stream :
    assert property (p_pair_stream);
  end
`endif

endmodule
