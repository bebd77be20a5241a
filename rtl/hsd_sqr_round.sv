module hsd_sqr_round
  import hsd_sqr_pkg::*;
#(
    parameter int IN_W = PROD_W + 2
) (
    input  logic                   i_clk,
    input  logic signed [IN_W-1:0] i_upper_re,
    input  logic signed [IN_W-1:0] i_upper_im,
    input  logic signed [IN_W-1:0] i_lower_re,
    input  logic signed [IN_W-1:0] i_lower_im,
    output elem_t                  o_upper,
    output elem_t                  o_lower,
    output logic                   o_overflow
);

  localparam int ROUND_W = IN_W - COEF_FRAC + 1;
  localparam logic signed [ROUND_W-1:0] MAX = ROUND_W'((1 << (ELEM_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] MIN = -ROUND_W'(1 << (ELEM_W - 1));

  // sat(rnd(x, 16), ELEM_W) with its overflow flag on top
  function automatic logic [ELEM_W:0] round_sat(input logic signed [IN_W-1:0] value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'(((IN_W + 1)'(value) + (IN_W + 1)'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC);
    if (rounded > MAX) round_sat = {1'b1, MAX[ELEM_W-1:0]};
    else if (rounded < MIN) round_sat = {1'b1, MIN[ELEM_W-1:0]};
    else round_sat = {1'b0, ELEM_W'(rounded)};
  endfunction

  logic  [ELEM_W:0] upper_re;
  logic  [ELEM_W:0] upper_im;
  logic  [ELEM_W:0] lower_re;
  logic  [ELEM_W:0] lower_im;
  elem_t            upper_r;
  elem_t            lower_r;
  logic             overflow_r;

  assign upper_re = round_sat(i_upper_re);
  assign upper_im = round_sat(i_upper_im);
  assign lower_re = round_sat(i_lower_re);
  assign lower_im = round_sat(i_lower_im);

  always_ff @(posedge i_clk) begin
    upper_r.re <= upper_re[ELEM_W-1:0];
    upper_r.im <= upper_im[ELEM_W-1:0];
    lower_r.re <= lower_re[ELEM_W-1:0];
    lower_r.im <= lower_im[ELEM_W-1:0];
    overflow_r <= upper_re[ELEM_W] | upper_im[ELEM_W] | lower_re[ELEM_W] | lower_im[ELEM_W];
  end

  assign o_upper = upper_r;
  assign o_lower = lower_r;
  assign o_overflow = overflow_r;

`ifndef SYNTHESIS
  // rnd(x, 16) lies in (x / 2^16 - 1/2, x / 2^16 + 1/2]
  function automatic logic rounded_close(input logic signed [IN_W-1:0] value, input logic signed [ELEM_W-1:0] result);
    real difference;
    difference = real'(int'(result)) - real'(longint'(value)) / real'(longint'(1) << COEF_FRAC);
    return difference > -0.5 && difference <= 0.5;
  endfunction

  function automatic logic at_limit(input logic signed [ELEM_W-1:0] result);
    return result == MAX[ELEM_W-1:0] || result == MIN[ELEM_W-1:0];
  endfunction

  logic input_known;

  assign input_known = !$isunknown({i_upper_re, i_upper_im, i_lower_re, i_lower_im});

  property p_round_close;
    @(posedge i_clk) input_known |=> o_overflow || rounded_close(
        $past(i_upper_re), o_upper.re
    ) && rounded_close(
        $past(i_upper_im), o_upper.im
    ) && rounded_close(
        $past(i_lower_re), o_lower.re
    ) && rounded_close(
        $past(i_lower_im), o_lower.im
    );
  endproperty
  a_round_close :
  assert property (p_round_close);

  property p_round_saturated;
    @(posedge i_clk) input_known |=> !o_overflow || at_limit(
        o_upper.re
    ) || at_limit(
        o_upper.im
    ) || at_limit(
        o_lower.re
    ) || at_limit(
        o_lower.im
    );
  endproperty
  a_round_saturated :
  assert property (p_round_saturated);
`endif

endmodule
