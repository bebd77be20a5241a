module hsd_rsqrt_newton
  import hsd_sqr_pkg::RS_U_W;
  import hsd_sqr_pkg::RS_Y_W;
  import hsd_sqr_pkg::RS_INDEX_W;
  import hsd_sqr_pkg::RS_D_W;
  import hsd_sqr_pkg::NEWTON_DEPTH;
(
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic [RS_U_W-1:0] i_mant,
    output logic [RS_Y_W-1:0] o_rsqrt,
    output logic [RS_U_W-1:0] o_mant
);

  localparam int SEED_W = 18;
  localparam int PRODUCT_W = RS_U_W + SEED_W;
  localparam int CORRECTION_W = SEED_W + 1 + RS_D_W;
  localparam int CORRECTION_SHIFT = 19;

  // d = 2^18 - rnd(p, 16) as one subtraction and a shift
  localparam int ONE_SHIFT = 18;
  localparam int ERROR_SHIFT = 16;
  localparam logic [PRODUCT_W-1:0] ERROR_BIAS = (PRODUCT_W'(1) << (ONE_SHIFT + ERROR_SHIFT)) +
      (PRODUCT_W'(1) << (ERROR_SHIFT - 1)) - PRODUCT_W'(1);

  logic        [      SEED_W-1:0] seed;
  logic        [      SEED_W-1:0] square;
  logic        [      SEED_W-1:0] square_r;
  logic        [      SEED_W-1:0] seed_r       [NEWTON_DEPTH-1];
  logic        [      RS_U_W-1:0] mant_r       [  NEWTON_DEPTH];
  logic        [   PRODUCT_W-1:0] product_r;
  logic signed [      RS_D_W-1:0] error_r;
  logic signed [CORRECTION_W-1:0] correction_r;
  logic        [      RS_Y_W-1:0] rsqrt_nxt;
  logic        [      RS_Y_W-1:0] rsqrt_r;

  // seed lookup
  hsd_rsqrt_table u_table (
      .i_index (i_mant[RS_U_W-1-:RS_INDEX_W]),
      .o_seed  (seed),
      .o_square(square)
  );

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      seed_r[0] <= seed;
      square_r  <= square;
      mant_r[0] <= i_mant;
      for (int s = 1; s < NEWTON_DEPTH - 1; s++) begin
        seed_r[s] <= seed_r[s-1];
      end
      for (int s = 1; s < NEWTON_DEPTH; s++) begin
        mant_r[s] <= mant_r[s-1];
      end
    end
  end

  // p = u * y0^2
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      product_r <= mant_r[0] * square_r;
    end
  end

  // d fits RS_D_W bits for u > 0 and meets a zero seed otherwise
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      error_r <= RS_D_W'((ERROR_BIAS - product_r) >> ERROR_SHIFT);
    end
  end

  // y0 * d
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      correction_r <= $signed({1'b0, seed_r[2]}) * error_r;
    end
  end

  // y = y0 + rnd(y0 * d, 19)
  assign rsqrt_nxt = RS_Y_W'(CORRECTION_W'($signed(
      {1'b0, seed_r[3]}
  )) + (correction_r >>> CORRECTION_SHIFT) + CORRECTION_W'($signed(
      {1'b0, correction_r[CORRECTION_SHIFT-1]}
  )));

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      rsqrt_r <= rsqrt_nxt;
    end
  end

  assign o_rsqrt = rsqrt_r;
  assign o_mant  = mant_r[NEWTON_DEPTH-1];

`ifndef SYNTHESIS
  // y within [-2.5e-5, +7.6e-6] of 2^26 / sqrt(u) for a normalized u, and zero below 2^16
  function automatic logic newton_close(input logic [RS_U_W-1:0] mant, input logic [RS_Y_W-1:0] inverse_mant);
    real error;
    if (mant < RS_U_W'(1 << 16)) return inverse_mant == '0;
    error = real'(inverse_mant) * $sqrt(real'(mant)) / 67108864.0 - 1.0;
    return error >= -2.5e-5 && error <= 7.6e-6;
  endfunction

  logic input_known;

  assign input_known = i_enable === 1'b1 && !$isunknown(i_mant);

  // checked once every stage has advanced since the mantissa entered
  property p_newton_accuracy;
    @(posedge i_clk) input_known ##1 (i_enable === 1'b1) [* NEWTON_DEPTH - 1] |=> newton_close(
        o_mant, o_rsqrt
    );
  endproperty
  a_newton_accuracy :
  assert property (p_newton_accuracy);
`endif

endmodule
