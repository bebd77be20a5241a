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

  // seed and newton step
  logic [RS_Y_W-1:0] rsqrt;
  logic [RS_U_W-1:0] mant_late;
  logic [RS_T_W-1:0] shift_late;

  hsd_rsqrt_newton u_newton (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_mant  (mant_r),
      .o_rsqrt (rsqrt),
      .o_mant  (mant_late)
  );

  hsd_sqr_delay #(
      .WIDTH(RS_T_W),
      .DEPTH(NEWTON_DEPTH)
  ) u_shift_delay (
      .i_clk (i_clk),
      .i_data(shift_1_r),
      .o_data(shift_late)
  );

  // s = rnd(u * y, 17)
  logic [RS_U_W+RS_Y_W-1:0] root_prod_r;
  logic [       RS_Y_W-1:0] rsqrt_7_r;
  logic [       RS_T_W-1:0] shift_7_r;

  always_ff @(posedge i_clk) begin
    root_prod_r <= mant_late * rsqrt;
    rsqrt_7_r   <= rsqrt;
    shift_7_r   <= shift_late;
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

`ifndef SYNTHESIS
  // y and s in their ranges, and within 5e-5 of 2^(17 + W/2 - t) / sqrt(n) and 2^(18 + t - W/2) sqrt(n)
  function automatic logic results_close(input logic [IN_W-1:0] value, input logic [RS_Y_W-1:0] inverse_mant,
                                         input logic [RS_S_W-1:0] root_mant, input logic [RS_T_W-1:0] exponent);
    real exact;
    real inverse;
    real square_root;
    if (value == '0) return inverse_mant == '0 && root_mant == '0;
    if (int'(inverse_mant) < (1 << 17) || int'(inverse_mant) > (1 << 18) - 6 || int'(root_mant) < 131069) return 1'b0;
    if (int'(exponent) > IN_W / 2) return 1'b0;
    exact = $sqrt(real'(value));
    inverse = real'(inverse_mant) * real'(longint'(1) << int'(exponent)) / real'(longint'(1) << (17 + IN_W / 2));
    square_root = real'(root_mant) * real'(longint'(1) << (IN_W / 2)) / real'(longint'(1) << (18 + int'(exponent)));
    return inverse * exact >= 1.0 - 5.0e-5 && inverse * exact <= 1.0 + 5.0e-5 &&
        square_root >= exact * (1.0 - 5.0e-5) && square_root <= exact * (1.0 + 5.0e-5);
  endfunction

  logic input_known;

  assign input_known = !$isunknown(i_value);

  property p_rsqrt_results;
    @(posedge i_clk) input_known |-> ##RSQRT_DEPTH results_close(
        $past(i_value, RSQRT_DEPTH), o_rsqrt, o_sqrt, o_shift
    );
  endproperty
  a_rsqrt_results :
  assert property (p_rsqrt_results);
`endif

endmodule
