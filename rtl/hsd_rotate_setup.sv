module hsd_rotate_setup
  import hsd_pkg::*;
#(
    parameter int OUT_STAGE = 12
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_enable,
    input  logic       [    N_STREAM-1:0][          R_W-1:0]            i_r_diag,
    input  r_cplx_t    [   N_OFFDIAG-1:0]                               i_r_offdiag,
    input  logic       [    N_STREAM-1:0][       PERM_W-1:0]            i_perm,
    input  recip_t                                                      i_inv_noise,
    input  mod_e       [    N_STREAM-1:0]                               i_modulation,
    input  logic       [             1:0]                               i_streams_minus_one,
    input  logic                                                        i_no_channel,
    input  logic       [      GAIN_W-1:0]                               i_gain,
    input  logic       [  AP_TDATA_W-1:0]                               i_ap_llr,
    input  logic       [    GAIN_A_W-1:0]                               i_ap_gain,
    input  logic       [        NV_W-1:0]                               i_noise_var,
    output logic       [    N_STREAM-1:0][       REFF_W-1:0]            o_reff_diag,
    output reff_cplx_t [   N_OFFDIAG-1:0]                               o_reff_off,
    output inv_reff_t  [    N_STREAM-1:0]                               o_inv_reff,
    output level_cfg_t [     N_LEVEL-1:0]                               o_cfg,
    output llr_scale_t                                                  o_scale,
    output logic       [     N_LEVEL-1:0][BITS_AXIS_MAX-1:0][LLR_W-1:0] o_ap_llr,
    output logic       [AP_PRODUCT_W-1:0]                               o_ap_product
);

  // column scaling
  localparam int REFF_SHIFT = KMOD_FRAC + R_FRAC - D_FRAC;
  localparam int DIAG_PRODUCT_W = R_W + KMOD_W;
  localparam int OFF_PRODUCT_W = R_W + KMOD_W + 1;

  // reciprocal square root of reff^2, in the reff domain
  localparam int SHIFT_W = $clog2(REFF_W + 1);
  localparam int LOW_W = REFF_W / 2;
  localparam int HIGH_W = REFF_W - LOW_W;
  localparam int CROSS_W = HIGH_W + LOW_W;
  localparam int MIDDLE_W = CROSS_W + 1;
  localparam int MIDDLE_SHIFT = LOW_W + 1;
  localparam int TOP_SHIFT = LOW_W - 1;
  localparam int SUM_W = 2 * HIGH_W + 1;
  localparam int U_W = 18;
  localparam int U_SHIFT = 2 * REFF_W - U_W - 2 * LOW_W;
  localparam int Y_W = 18;
  localparam int MANT_SHIFT = Y_W - RECIP_MANT_W;
  localparam int INV_EXP_OFFSET = REFF_W - 1;

  // llr scale: distances in lsb^2/65536, sigma^2 = 16 nv, gain q8.8, recip mantissa 12 bits
  localparam int GAIN_FRAC = 8;
  localparam int NOISE_UNIT_SHIFT = 4;
  localparam int SCALE_PRODUCT_W = GAIN_W + RECIP_MANT_W;
  localparam int SCALE_EXP_OFFSET = 2 * D_FRAC + NOISE_UNIT_SHIFT + GAIN_FRAC + RECIP_MANT_W - LLR_SCALE_BIAS;
  localparam int LENGTH_W = 6;

  // stages holding each result
  localparam int KMOD_STAGE = 1;
  localparam int REFF_STAGE = 3;
  localparam int MANT_STAGE = 7;
  localparam int INV_STAGE = MANT_STAGE + hsd_sqr_pkg::NEWTON_DEPTH;
  localparam int CFG_DELAY = OUT_STAGE - KMOD_STAGE + 1;
  localparam int REFF_DELAY = OUT_STAGE - REFF_STAGE + 1;
  localparam int INV_PAD = OUT_STAGE - INV_STAGE;
  localparam int RECIP_SHIFT_DELAY = INV_STAGE - REFF_STAGE;
  localparam int AP_STAGE = 2;
  localparam int AP_DELAY = OUT_STAGE - AP_STAGE + 1;
  localparam int PRODUCT_DELAY = OUT_STAGE - KMOD_STAGE + 1;

  function automatic logic [LENGTH_W-1:0] bit_length(input logic [31:0] value);
    logic [LENGTH_W-1:0] length;
    length = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) length = LENGTH_W'(b + 1);
    end
    return length;
  endfunction

  logic        [       N_STREAM-1:0][      STREAM_W-1:0]            column_stream;
  logic        [       N_STREAM-1:0][        KMOD_W-1:0]            kmod_nxt;
  logic        [       N_STREAM-1:0][        KMOD_W-1:0]            kmod_r;
  level_cfg_t  [        N_LEVEL-1:0]                                cfg_nxt;
  level_cfg_t  [        N_LEVEL-1:0]                                cfg_r            [        CFG_DELAY];
  logic        [       N_STREAM-1:0][           R_W-1:0]            r_diag_r;
  r_cplx_t     [      N_OFFDIAG-1:0]                                r_offdiag_r;

  logic        [SCALE_PRODUCT_W-1:0]                                scale_product_r;
  logic        [SCALE_PRODUCT_W-1:0]                                scale_value_r;
  logic        [       LENGTH_W-1:0]                                scale_length_r;
  logic        [    RECIP_EXP_W-1:0]                                noise_exp_r      [                2];
  llr_scale_t                                                       scale_nxt;
  llr_scale_t                                                       scale_r          [       REFF_DELAY];

  logic        [       N_STREAM-1:0][DIAG_PRODUCT_W-1:0]            diag_product_nxt;
  logic        [       N_STREAM-1:0][DIAG_PRODUCT_W-1:0]            diag_product_r;
  logic signed [  OFF_PRODUCT_W-1:0]                                off_product_nxt  [        N_OFFDIAG] [2];
  logic signed [  OFF_PRODUCT_W-1:0]                                off_product_r    [        N_OFFDIAG] [2];
  logic        [       N_STREAM-1:0][        REFF_W-1:0]            reff_diag_nxt;
  reff_cplx_t  [      N_OFFDIAG-1:0]                                reff_off_nxt;
  logic        [       N_STREAM-1:0][        REFF_W-1:0]            reff_diag_r      [       REFF_DELAY];
  reff_cplx_t  [      N_OFFDIAG-1:0]                                reff_off_r       [       REFF_DELAY];

  logic        [       N_STREAM-1:0][        REFF_W-1:0]            normal_nxt;
  logic        [       N_STREAM-1:0][       SHIFT_W-1:0]            recip_shift_nxt;
  logic        [       N_STREAM-1:0][        REFF_W-1:0]            normal_r;
  logic        [       N_STREAM-1:0][       SHIFT_W-1:0]            recip_shift_r    [RECIP_SHIFT_DELAY];
  logic        [       N_STREAM-1:0][      2*HIGH_W-1:0]            square_high_r;
  logic        [       N_STREAM-1:0][       CROSS_W-1:0]            square_cross_r;
  logic        [       N_STREAM-1:0][       2*LOW_W-1:0]            square_low_r;
  logic        [       N_STREAM-1:0][      2*HIGH_W-1:0]            square_high_2_r;
  logic        [       N_STREAM-1:0][      MIDDLE_W-1:0]            square_middle_r;
  logic        [       N_STREAM-1:0][           U_W-1:0]            mant_r;
  logic        [       N_STREAM-1:0][           Y_W-1:0]            root;
  inv_reff_t   [       N_STREAM-1:0]                                inv_reff;

  logic        [       N_STREAM-1:0][        LANE_W-1:0]            column_lane_nxt;
  logic        [       N_STREAM-1:0][        LANE_W-1:0]            column_lane_r;
  logic        [        N_LEVEL-1:0][ BITS_AXIS_MAX-1:0][LLR_W-1:0] ap_llr_nxt;
  logic        [        N_LEVEL-1:0][ BITS_AXIS_MAX-1:0][LLR_W-1:0] ap_llr_r         [         AP_DELAY];
  logic        [   AP_PRODUCT_W-1:0]                                ap_product_r     [    PRODUCT_DELAY];

  // stage 1: column constellations, level configuration, noise times gain, a priori lanes
  always_comb begin
    for (int j = 0; j < N_STREAM; j++) begin
      // A tone without a channel has an all-zero permutation, so the identity keeps the lane
      // layout of its zero llrs. Entries are two bits wide at every size, and the sort writes
      // only column numbers below N_STREAM.
      column_stream[j] = i_no_channel ? STREAM_W'(j) : STREAM_W'(i_perm[j]);
      kmod_nxt[j] = KMOD_TABLE[i_modulation[column_stream[j]]];
      column_lane_nxt[j] = i_ap_llr[LANE_W*column_stream[j]+:LANE_W];
    end
    for (int l = 0; l < N_LEVEL; l++) begin
      cfg_nxt[l].stream = PERM_W'(column_stream[N_STREAM-1-l/2]);
      if (PERM_W'(column_stream[N_STREAM-1-l/2]) <= i_streams_minus_one) begin
        cfg_nxt[l].bits = bits_per_axis(i_modulation[column_stream[N_STREAM-1-l/2]], 1'(l % 2));
      end else begin
        cfg_nxt[l].bits = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      kmod_r <= kmod_nxt;
      r_diag_r <= i_r_diag;
      r_offdiag_r <= i_r_offdiag;
      cfg_r[0] <= cfg_nxt;
      for (int s = 1; s < CFG_DELAY; s++) begin
        cfg_r[s] <= cfg_r[s-1];
      end
      scale_product_r <= i_gain * i_inv_noise.mantissa;
      noise_exp_r[0]  <= i_inv_noise.exponent;
      column_lane_r   <= column_lane_nxt;
    end
  end

  // A tone without a channel gets a zero product whatever its record holds, so a record
  // that was never written cannot send an unknown value into the tree.
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      ap_product_r[0] <= i_no_channel ? '0 : i_ap_gain * i_noise_var;
      for (int s = 1; s < PRODUCT_DELAY; s++) begin
        ap_product_r[s] <= ap_product_r[s-1];
      end
    end
  end

  // stage 2: a priori bytes of each level's axis, the imaginary axis after the real one's bits
  always_comb begin
    logic [2:0] bits;
    logic placed;
    for (int l = 0; l < N_LEVEL; l++) begin
      bits = cfg_r[0][l].bits;
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        ap_llr_nxt[l][k] = '0;
        for (int j = 0; j < LANE_LLR; j++) begin
          placed = (l % 2 == 1) ? (j == int'(bits) + k) : (j == k);
          if (placed && k < int'(bits)) begin
            ap_llr_nxt[l][k] = column_lane_r[N_STREAM-1-l/2][LLR_W*j+:LLR_W];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      ap_llr_r[0] <= ap_llr_nxt;
      for (int s = 1; s < AP_DELAY; s++) begin
        ap_llr_r[s] <= ap_llr_r[s-1];
      end
    end
  end

  // stage 2: column scale products, bit length of the scale product
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      diag_product_nxt[i] = r_diag_r[i] * kmod_r[i];
      for (int j = i + 1; j < N_STREAM; j++) begin
        off_product_nxt[offdiag_index(i, j)][0] = r_offdiag_r[offdiag_index(i, j)].re * $signed({1'b0, kmod_r[j]});
        off_product_nxt[offdiag_index(i, j)][1] = r_offdiag_r[offdiag_index(i, j)].im * $signed({1'b0, kmod_r[j]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      diag_product_r <= diag_product_nxt;
      off_product_r  <= off_product_nxt;
      scale_value_r  <= scale_product_r;
      scale_length_r <= bit_length(32'(scale_product_r));
      noise_exp_r[1] <= noise_exp_r[0];
    end
  end

  // stage 3: rounding to reff, llr scale
  always_comb begin
    logic [LENGTH_W-1:0] shift;
    for (int i = 0; i < N_STREAM; i++) begin
      reff_diag_nxt[i] = REFF_W'((diag_product_r[i] + DIAG_PRODUCT_W'(2 ** (REFF_SHIFT - 1))) >> REFF_SHIFT);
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
    if (i_enable) begin
      reff_diag_r[0] <= reff_diag_nxt;
      reff_off_r[0]  <= reff_off_nxt;
      scale_r[0]     <= scale_nxt;
      for (int s = 1; s < REFF_DELAY; s++) begin
        reff_diag_r[s] <= reff_diag_r[s-1];
        reff_off_r[s]  <= reff_off_r[s-1];
        scale_r[s]     <= scale_r[s-1];
      end
    end
  end

  // stage 4: normalize reff, the shift t of rsqrt(reff^2) is REFF_W - bl(reff)
  always_comb begin
    logic [SHIFT_W-1:0] length;
    for (int i = 0; i < N_STREAM; i++) begin
      length = '0;
      for (int b = 0; b < REFF_W; b++) begin
        if (reff_diag_r[0][i][b]) length = SHIFT_W'(b + 1);
      end
      recip_shift_nxt[i] = SHIFT_W'(REFF_W) - length;
      normal_nxt[i] = reff_diag_r[0][i] << recip_shift_nxt[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      normal_r <= normal_nxt;
      recip_shift_r[0] <= recip_shift_nxt;
      for (int s = 1; s < RECIP_SHIFT_DELAY; s++) begin
        recip_shift_r[s] <= recip_shift_r[s-1];
      end
    end
  end

  // stage 5: square of the normalized value in three partial products
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < N_STREAM; i++) begin
        square_high_r[i]  <= normal_r[i][REFF_W-1-:HIGH_W] * normal_r[i][REFF_W-1-:HIGH_W];
        square_cross_r[i] <= normal_r[i][REFF_W-1-:HIGH_W] * normal_r[i][LOW_W-1:0];
        square_low_r[i]   <= normal_r[i][LOW_W-1:0] * normal_r[i][LOW_W-1:0];
      end
    end
  end

  // stage 6: cross and low terms, exact in the bits that reach the mantissa
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < N_STREAM; i++) begin
        square_middle_r[i] <= MIDDLE_W'(square_cross_r[i]) + MIDDLE_W'(square_low_r[i] >> MIDDLE_SHIFT);
        square_high_2_r[i] <= square_high_r[i];
      end
    end
  end

  // stage 7: mantissa u, the top bits of reff^2 * 4^t
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int i = 0; i < N_STREAM; i++) begin
        mant_r[i] <= U_W'((SUM_W'(square_high_2_r[i]) + SUM_W'(square_middle_r[i] >> TOP_SHIFT)) >> U_SHIFT);
      end
    end
  end

  // stages 8 to 12: seed and newton step
  for (genvar i = 0; i < N_STREAM; i++) begin : g_newton
    // the mantissa leaves the step unused, as s is not formed here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [U_W-1:0] mant_late;
    /* verilator lint_on UNUSEDSIGNAL */

    hsd_rsqrt_newton u_newton (
        .i_clk   (i_clk),
        .i_enable(i_enable),
        .i_mant  (mant_r[i]),
        .o_rsqrt (root[i]),
        .o_mant  (mant_late)
    );
  end

  // reciprocal, mantissa y >> 6 and exponent 23 - t
  always_comb begin
    for (int i = 0; i < N_STREAM; i++) begin
      inv_reff[i].mantissa = RECIP_MANT_W'(root[i] >> MANT_SHIFT);
      // reff = 0 gives t = REFF_W, and the exponent wraps to all ones beside a zero mantissa
      inv_reff[i].exponent = INVR_EXP_W'(INV_EXP_OFFSET) - INVR_EXP_W'(recip_shift_r[RECIP_SHIFT_DELAY-1][i]);
    end
  end

  if (INV_PAD > 0) begin : g_inv_pad
    inv_reff_t [N_STREAM-1:0] inv_reff_r[INV_PAD];

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        inv_reff_r[0] <= inv_reff;
        for (int s = 1; s < INV_PAD; s++) begin
          inv_reff_r[s] <= inv_reff_r[s-1];
        end
      end
    end

    assign o_inv_reff = inv_reff_r[INV_PAD-1];
  end else begin : g_inv_direct
    assign o_inv_reff = inv_reff;
  end

  assign o_reff_diag = reff_diag_r[REFF_DELAY-1];
  assign o_reff_off = reff_off_r[REFF_DELAY-1];
  assign o_scale = scale_r[REFF_DELAY-1];
  assign o_cfg = cfg_r[CFG_DELAY-1];
  assign o_ap_llr = ap_llr_r[AP_DELAY-1];
  assign o_ap_product = ap_product_r[PRODUCT_DELAY-1];

  // kmod is at most 2^KMOD_FRAC, so scaled r needs R_W + KMOD_FRAC - REFF_SHIFT bits, signed or not
  if (R_W + KMOD_FRAC - REFF_SHIFT > REFF_W) begin : g_reff_check
    $error("hsd_rotate_setup: %0d-bit r does not fit %0d-bit reff after scaling", R_W, REFF_W);
  end

  if (2 ** STREAM_W != N_STREAM) begin : g_stream_check
    $error("hsd_rotate_setup: %0d streams cannot be indexed by %0d bits", N_STREAM, STREAM_W);
  end

`ifndef SYNTHESIS
  initial begin
    assert (OUT_STAGE >= INV_STAGE)
    else $fatal(1, "setup outputs requested before the reciprocal is ready");
    assert (REFF_W % 2 == 0 && U_SHIFT >= 0 && MANT_SHIFT >= 0 && U_W == hsd_sqr_pkg::RS_U_W && Y_W == hsd_sqr_pkg::RS_Y_W)
    else $fatal(1, "reff width does not suit the reciprocal square root");
  end
`endif

endmodule
