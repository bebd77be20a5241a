module hsd_sqr_rsqrt
  import hsd_sqr_pkg::*;
#(
    parameter int IN_W = PAIR_W
) (
    input  logic              i_clk,
    input  logic [  IN_W-1:0] i_value,
    output logic [RS_Y_W-1:0] o_rsqrt,
    output logic [RS_S_W-1:0] o_sqrt,
    output logic [RS_T_W-1:0] o_shift
);

  localparam int LENGTH_W = $clog2(IN_W + 1);
  localparam int SEED_W = 18;
  localparam int P_W = RS_U_W + SEED_W;
  localparam int Q_W = SEED_W + 1 + RS_D_W;

  // t = (IN_W - bl(n)) / 2
  logic [  IN_W-1:0] value_r;
  logic [RS_T_W-1:0] shift_r;
  logic [RS_T_W-1:0] shift_nxt;

  always_comb begin
    logic [LENGTH_W-1:0] length;
    length = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (i_value[i]) length = LENGTH_W'(i + 1);
    end
    shift_nxt = RS_T_W'((IN_W - int'(length)) >> 1);
  end

  always_ff @(posedge i_clk) begin
    value_r <= i_value;
    shift_r <= shift_nxt;
  end

  // mantissa u, the top bits of n * 4^t
  logic [RS_U_W-1:0] mant_r;
  logic [RS_T_W-1:0] shift_1_r;

  always_ff @(posedge i_clk) begin
    mant_r <= RS_U_W'((value_r << (2 * shift_r)) >> (IN_W - RS_U_W));
    shift_1_r <= shift_r;
  end

  // seed lookup
  logic [SEED_W-1:0] seed;
  logic [SEED_W-1:0] square;
  logic [SEED_W-1:0] seed_r;
  logic [SEED_W-1:0] square_r;
  logic [RS_U_W-1:0] mant_2_r;
  logic [RS_T_W-1:0] shift_2_r;

  hsd_rsqrt_table u_table (
      .i_index (mant_r[RS_U_W-1-:RS_INDEX_W]),
      .o_seed  (seed),
      .o_square(square)
  );

  always_ff @(posedge i_clk) begin
    seed_r <= seed;
    square_r <= square;
    mant_2_r <= mant_r;
    shift_2_r <= shift_1_r;
  end

  // newton step, p = u * y0^2
  logic [   P_W-1:0] error_prod_r;
  logic [SEED_W-1:0] seed_3_r;
  logic [RS_U_W-1:0] mant_3_r;
  logic [RS_T_W-1:0] shift_3_r;

  always_ff @(posedge i_clk) begin
    error_prod_r <= mant_2_r * square_r;
    seed_3_r <= seed_r;
    mant_3_r <= mant_2_r;
    shift_3_r <= shift_2_r;
  end

  // d = 2^18 - rnd(p, 16) as one subtraction, which fits RS_D_W bits for n > 0
  localparam logic [P_W-1:0] ERROR_BIAS = (P_W'(1) << 34) + (P_W'(1) << 15) - P_W'(1);

  logic signed [RS_D_W-1:0] error_r;
  logic        [SEED_W-1:0] seed_4_r;
  logic        [RS_U_W-1:0] mant_4_r;
  logic        [RS_T_W-1:0] shift_4_r;

  always_ff @(posedge i_clk) begin
    error_r   <= RS_D_W'((ERROR_BIAS - error_prod_r) >> 16);
    seed_4_r  <= seed_3_r;
    mant_4_r  <= mant_3_r;
    shift_4_r <= shift_3_r;
  end

  // y0 * d
  logic signed [   Q_W-1:0] correction_r;
  logic        [SEED_W-1:0] seed_5_r;
  logic        [RS_U_W-1:0] mant_5_r;
  logic        [RS_T_W-1:0] shift_5_r;

  always_ff @(posedge i_clk) begin
    correction_r <= $signed({1'b0, seed_4_r}) * error_r;
    seed_5_r <= seed_4_r;
    mant_5_r <= mant_4_r;
    shift_5_r <= shift_4_r;
  end

  // y = y0 + rnd(y0 * d, 19)
  logic [RS_Y_W-1:0] rsqrt_r;
  logic [RS_U_W-1:0] mant_6_r;
  logic [RS_T_W-1:0] shift_6_r;

  always_ff @(posedge i_clk) begin
    rsqrt_r <= RS_Y_W'(Q_W'($signed(
        {1'b0, seed_5_r}
    )) + (correction_r >>> 19) + Q_W'($signed(
        {1'b0, correction_r[18]}
    )));
    mant_6_r <= mant_5_r;
    shift_6_r <= shift_5_r;
  end

  // s = rnd(u * y, 17)
  logic [RS_U_W+RS_Y_W-1:0] root_prod_r;
  logic [       RS_Y_W-1:0] rsqrt_7_r;
  logic [       RS_T_W-1:0] shift_7_r;

  always_ff @(posedge i_clk) begin
    root_prod_r <= mant_6_r * rsqrt_r;
    rsqrt_7_r   <= rsqrt_r;
    shift_7_r   <= shift_6_r;
  end

  logic [RS_S_W-1:0] sqrt_r;
  logic [RS_Y_W-1:0] rsqrt_8_r;
  logic [RS_T_W-1:0] shift_8_r;

  always_ff @(posedge i_clk) begin
    sqrt_r <= RS_S_W'((root_prod_r + (1 << 16)) >> 17);
    rsqrt_8_r <= rsqrt_7_r;
    shift_8_r <= shift_7_r;
  end

  assign o_rsqrt = rsqrt_8_r;
  assign o_sqrt  = sqrt_r;
  assign o_shift = shift_8_r;

endmodule
