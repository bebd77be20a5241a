module hsd_sqr_scale
  import hsd_sqr_pkg::*;
#(
    parameter int VALUE_W = ELEM_W,
    parameter logic signed [COEF_W-1:0] FORCE_VALUE = '0
) (
    input  logic                      i_clk,
    input  logic signed [VALUE_W-1:0] i_value,
    input  logic        [ RS_Y_W-1:0] i_rsqrt,
    input  logic        [        5:0] i_shift,
    input  logic                      i_force,
    output logic signed [ COEF_W-1:0] o_coef
);

  localparam int PRODUCT_W = VALUE_W + RS_Y_W + 1;

  logic signed [PRODUCT_W-1:0] product_r;
  logic        [          5:0] shift_r;
  logic                        force_r;
  logic signed [   COEF_W-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    product_r <= i_value * $signed({1'b0, i_rsqrt});
    shift_r   <= i_shift;
    force_r   <= i_force;
  end

  // rnd(product, shift) for shift >= 1
  always_ff @(posedge i_clk) begin
    if (force_r) begin
      coef_r <= FORCE_VALUE;
    end else begin
      coef_r <= COEF_W'(((product_r >>> (shift_r - 6'd1)) + PRODUCT_W'(1)) >>> 1);
    end
  end

  assign o_coef = coef_r;

endmodule
