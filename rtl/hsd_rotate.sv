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

  // derotation, y' in lsb/16
  localparam int TRIG_W = 16;
  localparam int TRIG_MAG_W = TRIG_W - 1;
  localparam int TRIG_FRAC = 14;
  localparam int YD_W = 18;
  localparam int YD_FRAC = 4;
  localparam int DEROT_PRODUCT_W = SAMPLE_W + TRIG_W;
  localparam int DEROT_SUM_W = DEROT_PRODUCT_W + 1;
  localparam int DEROT_SHIFT = TRIG_FRAC - YD_FRAC;
  localparam int DEROT_ROUND_W = DEROT_SUM_W - DEROT_SHIFT;

  // q^h y, one adder level a stage and at least two levels, so that a smaller build keeps the stage count
  localparam int QY_PRODUCT_W = Q_W + YD_W;
  localparam int QY_TERM_W = QY_PRODUCT_W + 1;
  localparam int RX_LEVELS = $clog2(N_RX);
  localparam int SUM_LEVELS = RX_LEVELS > 2 ? RX_LEVELS : 2;
  localparam int Z_SUM_W = QY_TERM_W + RX_LEVELS;
  localparam int Z_SHIFT = Q_FRAC + YD_FRAC - D_FRAC;
  localparam int Z_ROUND_W = Z_SUM_W - Z_SHIFT;

  // stages holding each result
  localparam int YD_STAGE = 7;
  localparam int QH_STAGE = 8;
  localparam int TERM_STAGE = QH_STAGE + 1;
  localparam int Z_STAGE = TERM_STAGE + SUM_LEVELS + 1;
  localparam int OUT_PAD = ROTATE_DEPTH - Z_STAGE;
  localparam int Y_DELAY = 4;
  localparam int QH_DELAY = QH_STAGE - 1;
  localparam int OVF_Y_DELAY = Z_STAGE - YD_STAGE;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } sample_t;

  typedef struct packed {
    logic signed [YD_W-1:0] im;
    logic signed [YD_W-1:0] re;
  } derotated_t;

  // per-tone fields that only travel to the side record
  typedef struct packed {
    logic [AP_SLOT_W-1:0] ap_slot;
    logic                 no_channel;
    logic [CLIP_W-1:0]    clip;
    logic [N_STREAM-1:0]  lane_valid;
  } carry_t;

  typedef logic [BITS_AXIS_MAX-1:0][LLR_W-1:0] axis_llr_t;

  typedef struct packed {
    level_row_t [N_LEVEL-1:0] rows;
    llr_side_t                side;
  } result_t;

  logic                                          enable;
  logic        [   ROTATE_DEPTH-1:0]             valid_r;

  logic signed [         TONE_W-1:0]             tone_offset;
  logic signed [        ANGLE_W-1:0]             angle_product_nxt;
  logic        [        ANGLE_W-1:0]             angle_product_r;
  logic        [        PHASE_W-1:0]             phase_r;
  logic        [  ANGLE_INDEX_W-1:0]             angle_index_nxt;
  logic        [  ANGLE_INDEX_W-1:0]             angle_index_r;
  logic        [     TRIG_MAG_W-1:0]             table_cos;
  logic        [     TRIG_MAG_W-1:0]             table_sin;
  logic        [     TRIG_MAG_W-1:0]             table_cos_r;
  logic        [     TRIG_MAG_W-1:0]             table_sin_r;
  logic        [                1:0]             quadrant_r;
  logic signed [         TRIG_W-1:0]             cos_nxt;
  logic signed [         TRIG_W-1:0]             sin_nxt;
  logic signed [         TRIG_W-1:0]             cos_r;
  logic signed [         TRIG_W-1:0]             sin_r;

  sample_t     [           N_RX-1:0]             y_pipe_r          [ Y_DELAY];
  logic signed [DEROT_PRODUCT_W-1:0]             derot_product_nxt [    N_RX] [   4];
  logic signed [DEROT_PRODUCT_W-1:0]             derot_product_r   [    N_RX] [   4];
  logic signed [    DEROT_SUM_W-1:0]             derot_sum_nxt     [    N_RX] [   2];
  logic signed [    DEROT_SUM_W-1:0]             derot_sum_r       [    N_RX] [   2];
  derotated_t  [           N_RX-1:0]             yd_nxt;
  derotated_t  [           N_RX-1:0]             yd_r;
  logic                                          overflow_y_nxt;
  logic        [    OVF_Y_DELAY-1:0]             overflow_y_r;

  q_cplx_t     [       N_STREAM-1:0][  N_RX-1:0] qh_pipe_r         [QH_DELAY];
  q_cplx_t     [       N_STREAM-1:0][  N_RX-1:0] qh;
  logic signed [   QY_PRODUCT_W-1:0]             qy_product_nxt    [N_STREAM] [N_RX] [4];
  logic signed [   QY_PRODUCT_W-1:0]             qy_product_r      [N_STREAM] [N_RX] [4];
  logic signed [      QY_TERM_W-1:0]             qy_term_nxt       [N_STREAM] [N_RX] [2];
  logic signed [      QY_TERM_W-1:0]             qy_term_r         [N_STREAM] [N_RX] [2];
  logic signed [        Z_SUM_W-1:0]             z_sum             [N_STREAM] [   2];
  z_cplx_t     [       N_STREAM-1:0]             z_nxt;
  z_cplx_t     [       N_STREAM-1:0]             z_r;
  logic                                          overflow_nxt;
  logic                                          overflow_r;

  carry_t                                        carry_r           [ Z_STAGE];
  logic        [       N_STREAM-1:0][REFF_W-1:0] reff_diag;
  reff_cplx_t  [      N_OFFDIAG-1:0]             reff_off;
  inv_reff_t   [       N_STREAM-1:0]             inv_reff;
  level_cfg_t  [        N_LEVEL-1:0]             cfg;
  llr_scale_t                                    scale;
  axis_llr_t   [        N_LEVEL-1:0]             ap_llr;
  logic        [   AP_PRODUCT_W-1:0]             ap_product;

  result_t                                       result_nxt;
  result_t                                       result_r          [ OUT_PAD];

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

  // q^h waits for y'
  always_ff @(posedge i_clk) begin
    if (enable) begin
      qh_pipe_r[0] <= i_job.record.qh;
      for (int s = 1; s < QH_DELAY; s++) begin
        qh_pipe_r[s] <= qh_pipe_r[s-1];
      end
    end
  end

  assign qh = qh_pipe_r[QH_DELAY-1];

  // stage 8: q^h y products
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      for (int k = 0; k < N_RX; k++) begin
        qy_product_nxt[i][k][0] = qh[i][k].re * yd_r[k].re;
        qy_product_nxt[i][k][1] = qh[i][k].im * yd_r[k].im;
        qy_product_nxt[i][k][2] = qh[i][k].re * yd_r[k].im;
        qy_product_nxt[i][k][3] = qh[i][k].im * yd_r[k].re;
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

  // stages 10 on: pairs, quads, then the full sum, each level one bit wider until it holds N_RX terms
  for (genvar level = 1; level <= SUM_LEVELS; level++) begin : g_sum
    localparam int WIDTH = QY_TERM_W + (level < RX_LEVELS ? level : RX_LEVELS);
    localparam int COUNT = (N_RX + 2 ** level - 1) / 2 ** level;
    localparam int INPUTS = (N_RX + 2 ** (level - 1) - 1) / 2 ** (level - 1);

    logic signed [WIDTH-1:0] part[N_STREAM][INPUTS][2];
    logic signed [WIDTH-1:0] sum_nxt[N_STREAM][COUNT][2];
    logic signed [WIDTH-1:0] sum_r[N_STREAM][COUNT][2];

    if (level == 1) begin : g_terms
      always_comb begin
        for (int i = 0; i < N_STREAM; i++) begin
          for (int k = 0; k < N_RX; k++) begin
            for (int p = 0; p < 2; p++) begin
              part[i][k][p] = WIDTH'(qy_term_r[i][k][p]);
            end
          end
        end
      end
    end else begin : g_partial
      always_comb begin
        for (int i = 0; i < N_STREAM; i++) begin
          for (int k = 0; k < INPUTS; k++) begin
            for (int p = 0; p < 2; p++) begin
              part[i][k][p] = WIDTH'(g_sum[level-1].sum_r[i][k][p]);
            end
          end
        end
      end
    end

    always_comb begin
      for (int i = 0; i < N_STREAM; i++) begin
        for (int h = 0; h < COUNT; h++) begin
          for (int p = 0; p < 2; p++) begin
            sum_nxt[i][h][p] = part[i][2*h][p];
            if (2 * h + 1 < INPUTS) begin
              sum_nxt[i][h][p] = sum_nxt[i][h][p] + part[i][2*h+1][p];
            end
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (enable) begin
        sum_r <= sum_nxt;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      for (int p = 0; p < 2; p++) begin
        z_sum[i][p] = Z_SUM_W'(g_sum[SUM_LEVELS].sum_r[i][0][p]);
      end
    end
  end

  // last stage: round and saturate z
  always_comb begin
    logic signed [Z_ROUND_W-1:0] rounded;
    logic signed [Z_W-1:0] part[2];
    overflow_nxt = overflow_y_r[OVF_Y_DELAY-1];
    for (int i = 0; i < N_STREAM; i++) begin
      for (int p = 0; p < 2; p++) begin
        rounded = Z_ROUND_W'((z_sum[i][p] + Z_SUM_W'(2 ** (Z_SHIFT - 1))) >>> Z_SHIFT);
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

  // column setup, from the record alone and so started at once
  hsd_rotate_setup #(
      .OUT_STAGE(Z_STAGE)
  ) u_setup (
      .i_clk              (i_clk),
      .i_enable           (enable),
      .i_r_diag           (i_job.record.r_diag),
      .i_r_offdiag        (i_job.record.r_offdiag),
      .i_perm             (i_job.record.perm),
      .i_inv_noise        (i_job.record.inv_noise),
      .i_modulation       (i_job.modulation),
      .i_streams_minus_one(i_job.streams_minus_one),
      .i_no_channel       (i_job.no_channel),
      .i_gain             (i_job.gain),
      .i_ap_llr           (i_job.ap_llr),
      .i_ap_gain          (i_job.ap_gain),
      .i_noise_var        (i_job.record.noise_var),
      .o_reff_diag        (reff_diag),
      .o_reff_off         (reff_off),
      .o_inv_reff         (inv_reff),
      .o_cfg              (cfg),
      .o_scale            (scale),
      .o_ap_llr           (ap_llr),
      .o_ap_product       (ap_product)
  );

  always_ff @(posedge i_clk) begin
    if (enable) begin
      carry_r[0] <= '{
          ap_slot: i_job.ap_slot,
          no_channel: i_job.no_channel,
          clip: i_job.clip,
          lane_valid: i_job.lane_valid
      };
      for (int s = 1; s < Z_STAGE; s++) begin
        carry_r[s] <= carry_r[s-1];
      end
    end
  end

  // level rows
  always_comb begin
    for (int l = 0; l < N_LEVEL; l++) begin
      result_nxt.rows[l].cfg = cfg[l];
      result_nxt.rows[l].z = (l % 2 == 1) ? z_r[N_STREAM-1-l/2].im : z_r[N_STREAM-1-l/2].re;
      result_nxt.rows[l].r_diag = reff_diag[N_STREAM-1-l/2];
      result_nxt.rows[l].inv_r = inv_reff[N_STREAM-1-l/2];
      result_nxt.rows[l].ap_llr = ap_llr[l];
      result_nxt.rows[l].ap_product = '0;
      for (int o = 0; o < N_STREAM - 1; o++) begin
        if (N_STREAM - 1 - l / 2 + o + 1 < N_STREAM) begin
          result_nxt.rows[l].r_off[o] = reff_off[offdiag_index(N_STREAM-1-l/2, N_STREAM-l/2+o)];
        end else begin
          result_nxt.rows[l].r_off[o] = '0;
        end
      end
    end
    result_nxt.side.ap_slot = carry_r[Z_STAGE-1].ap_slot;
    result_nxt.side.ap_product = ap_product;
    result_nxt.side.overflow = overflow_r;
    result_nxt.side.no_channel = carry_r[Z_STAGE-1].no_channel;
    result_nxt.side.lane_valid = carry_r[Z_STAGE-1].lane_valid;
    result_nxt.side.clip = carry_r[Z_STAGE-1].clip;
    result_nxt.side.scale = scale;
    result_nxt.side.cfg = cfg;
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

  // the product travels once, in the side record, and is copied into every row at the output
  always_comb begin
    o_rows = result_r[OUT_PAD-1].rows;
    for (int l = 0; l < N_LEVEL; l++) begin
      o_rows[l].ap_product = result_r[OUT_PAD-1].side.ap_product;
    end
  end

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

  property p_no_channel_product;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && o_side.no_channel |-> o_side.ap_product == '0;
  endproperty
  a_no_channel_product :
  assert property (p_no_channel_product);

  property p_freeze_holds;
    @(posedge i_clk) disable iff (!i_rst_n) i_freeze |=> $stable(
        valid_r
    );
  endproperty
  a_freeze_holds :
  assert property (p_freeze_holds);

  // the setup keeps only the low STREAM_W bits of each permutation entry
  for (genvar j = 0; j < N_STREAM; j++) begin : g_perm_check
    property p_perm_range;
      @(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_job.no_channel |-> int'(i_job.record.perm[j]) < N_STREAM;
    endproperty
    a_perm_range :
    assert property (p_perm_range);
  end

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

    // a priori bytes only for the bits a level carries, one product for the tone
    property p_apriori_row;
      @(posedge i_clk) disable iff (!i_rst_n) o_valid |->
          o_rows[l].ap_product == o_side.ap_product &&
          (o_rows[l].ap_llr >> (LLR_W * int'(o_rows[l].cfg.bits))) == '0;
    endproperty
    a_apriori_row :
    assert property (p_apriori_row);

    // a nonzero diagonal gets a normalized reciprocal, a zero one a zero mantissa
    property p_recip_normalized;
      @(posedge i_clk) disable iff (!i_rst_n) o_valid |->
          o_rows[l].inv_r.mantissa[RECIP_MANT_W-1] == (o_rows[l].r_diag != '0) &&
          (o_rows[l].r_diag != '0 || o_rows[l].inv_r.mantissa == '0);
    endproperty
    a_recip_normalized :
    assert property (p_recip_normalized);
  end
`endif

endmodule
