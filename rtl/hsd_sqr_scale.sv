module hsd_sqr_scale
  import hsd_sqr_pkg::*;
#(
    parameter int VALUE_W = ELEM_W,
    parameter logic signed [COEF_W-1:0] FORCE_VALUE = '0,
    parameter int COPIES = 1
) (
    input  logic                                  i_clk,
    input  logic signed [VALUE_W-1:0]             i_value,
    input  logic        [ RS_Y_W-1:0]             i_rsqrt,
    input  logic        [        5:0]             i_shift,
    input  logic                                  i_force,
    output logic        [ COPIES-1:0][COEF_W-1:0] o_coef
);

  localparam int PRODUCT_W = VALUE_W + RS_Y_W + 1;
  localparam int LOW_W = RS_Y_W / 2;
  localparam int HIGH_W = RS_Y_W - LOW_W;
  localparam int PART_W = VALUE_W + HIGH_W + 1;

  // The product takes two stages, the products of the reciprocal's two halves
  // and then their sum, because a full multiply behind the reciprocal's
  // fan-out missed the clock.
  logic signed [PART_W-1:0] low_r;
  logic signed [PART_W-1:0] high_r;
  logic        [       5:0] shift_0_r;
  logic                     force_0_r;

  always_ff @(posedge i_clk) begin
    low_r     <= i_value * $signed({1'b0, i_rsqrt[LOW_W-1:0]});
    high_r    <= i_value * $signed({1'b0, i_rsqrt[RS_Y_W-1:LOW_W]});
    shift_0_r <= i_shift;
    force_0_r <= i_force;
  end

  logic signed [PRODUCT_W-1:0] product_r;
  logic        [          5:0] shift_r;
  logic                        force_r;

  always_ff @(posedge i_clk) begin
    product_r <= (PRODUCT_W'(high_r) <<< LOW_W) + PRODUCT_W'(low_r);
    shift_r   <= shift_0_r;
    force_r   <= force_0_r;
  end

  // rnd(product, shift) for shift >= 1
  logic signed [COEF_W-1:0] coef_nxt;

  assign coef_nxt = force_r ? FORCE_VALUE : COEF_W'(((product_r >>> (shift_r - 6'd1)) + PRODUCT_W'(1)) >>> 1);

  // Each copy drives its own group of rotations. Synthesis must not merge the
  // copies, because one register would then load every multiplier of the step.
  (* dont_touch = "true" *) logic [COPIES-1:0][COEF_W-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < COPIES; copy++) coef_r[copy] <= coef_nxt;
  end

  assign o_coef = coef_r;

`ifndef SYNTHESIS
  // rnd(value * rsqrt, shift) lies in (exact - 1/2, exact + 1/2] whenever it fits the coefficient
  function automatic logic scaled_close(input logic signed [VALUE_W-1:0] value, input logic [RS_Y_W-1:0] rsqrt,
                                        input logic [5:0] shift, input logic signed [COEF_W-1:0] coef);
    real exact;
    real difference;
    if (shift == '0 || shift > 6'd40) return 1'b1;
    exact = real'(longint'(value)) * real'(longint'(rsqrt)) / real'(longint'(1) << shift);
    if (exact >= real'(1 << (COEF_W - 1)) - 0.5 || exact < -real'(1 << (COEF_W - 1)) - 0.5) return 1'b1;
    difference = real'(int'(coef)) - exact;
    return difference > -0.5 && difference <= 0.5;
  endfunction

  logic input_known;

  assign input_known = !$isunknown({i_value, i_rsqrt, i_shift, i_force});

  function automatic logic copies_equal(input logic [COPIES-1:0][COEF_W-1:0] coef);
    for (int copy = 1; copy < COPIES; copy++) begin
      if (coef[copy] != coef[0]) return 1'b0;
    end
    return 1'b1;
  endfunction

  property p_scale_forced;
    @(posedge i_clk) input_known && i_force |-> ##SCALE_DEPTH o_coef[0] == FORCE_VALUE;
  endproperty
  a_scale_forced :
  assert property (p_scale_forced);

  property p_scale_rounded;
    @(posedge i_clk) input_known && !i_force |-> ##SCALE_DEPTH scaled_close(
        $past(i_value, SCALE_DEPTH), $past(i_rsqrt, SCALE_DEPTH), $past(i_shift, SCALE_DEPTH), o_coef[0]
    );
  endproperty
  a_scale_rounded :
  assert property (p_scale_rounded);

  a_scale_copies :
  assert property (@(posedge i_clk) input_known |-> ##SCALE_DEPTH copies_equal(o_coef));
`endif

endmodule
