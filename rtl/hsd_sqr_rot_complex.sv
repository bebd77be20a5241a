module hsd_sqr_rot_complex
  import hsd_sqr_pkg::*;
(
    input  logic  i_clk,
    input  coef_t i_c,
    input  coef_t i_s,
    input  elem_t i_upper,
    input  elem_t i_lower,
    output elem_t o_upper,
    output elem_t o_lower,
    output logic  o_overflow
);

  localparam int SUM_W = PROD_W + 2;

  // products
  logic signed [PROD_W-1:0] c_re_x_re_r;
  logic signed [PROD_W-1:0] c_im_x_im_r;
  logic signed [PROD_W-1:0] c_re_x_im_r;
  logic signed [PROD_W-1:0] c_im_x_re_r;
  logic signed [PROD_W-1:0] s_re_y_re_r;
  logic signed [PROD_W-1:0] s_im_y_im_r;
  logic signed [PROD_W-1:0] s_re_y_im_r;
  logic signed [PROD_W-1:0] s_im_y_re_r;
  logic signed [PROD_W-1:0] s_re_x_re_r;
  logic signed [PROD_W-1:0] s_im_x_im_r;
  logic signed [PROD_W-1:0] s_re_x_im_r;
  logic signed [PROD_W-1:0] s_im_x_re_r;
  logic signed [PROD_W-1:0] c_re_y_re_r;
  logic signed [PROD_W-1:0] c_im_y_im_r;
  logic signed [PROD_W-1:0] c_re_y_im_r;
  logic signed [PROD_W-1:0] c_im_y_re_r;

  always_ff @(posedge i_clk) begin
    c_re_x_re_r <= i_c.re * i_upper.re;
    c_im_x_im_r <= i_c.im * i_upper.im;
    c_re_x_im_r <= i_c.re * i_upper.im;
    c_im_x_re_r <= i_c.im * i_upper.re;
    s_re_y_re_r <= i_s.re * i_lower.re;
    s_im_y_im_r <= i_s.im * i_lower.im;
    s_re_y_im_r <= i_s.re * i_lower.im;
    s_im_y_re_r <= i_s.im * i_lower.re;
    s_re_x_re_r <= i_s.re * i_upper.re;
    s_im_x_im_r <= i_s.im * i_upper.im;
    s_re_x_im_r <= i_s.re * i_upper.im;
    s_im_x_re_r <= i_s.im * i_upper.re;
    c_re_y_re_r <= i_c.re * i_lower.re;
    c_im_y_im_r <= i_c.im * i_lower.im;
    c_re_y_im_r <= i_c.re * i_lower.im;
    c_im_y_re_r <= i_c.im * i_lower.re;
  end

  // Each sum is kept as a high part and a low part, value = high * 2^LOW_W +
  // low, so that no stage holds a full-width carry chain. Full-width sums,
  // built as ripple adders to save area, missed the clock after placement.
  localparam int LOW_W = COEF_FRAC;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int PART_W = LOW_W + 2;
  localparam logic signed [PART_W-1:0] LOW_MASK = PART_W'((1 << LOW_W) - 1);

  function automatic logic signed [HIGH_W-1:0] high_of(input logic signed [PROD_W-1:0] product);
    return HIGH_W'(product >>> LOW_W);
  endfunction

  function automatic logic signed [PART_W-1:0] low_of(input logic signed [PROD_W-1:0] product);
    return PART_W'(product & PROD_W'(LOW_MASK));
  endfunction

  // carries of a low part, its value above the low LOW_W bits
  function automatic logic signed [HIGH_W-1:0] carry_of(input logic signed [PART_W-1:0] low);
    return HIGH_W'(low >>> LOW_W);
  endfunction

  function automatic logic signed [PART_W-1:0] rest_of(input logic signed [PART_W-1:0] low);
    return low & LOW_MASK;
  endfunction

  // conj(c) x + conj(s) y and c y - s x
  logic signed [HIGH_W-1:0] upper_re_x_high_r;
  logic signed [HIGH_W-1:0] upper_re_y_high_r;
  logic signed [HIGH_W-1:0] upper_im_x_high_r;
  logic signed [HIGH_W-1:0] upper_im_y_high_r;
  logic signed [HIGH_W-1:0] lower_re_x_high_r;
  logic signed [HIGH_W-1:0] lower_re_y_high_r;
  logic signed [HIGH_W-1:0] lower_im_x_high_r;
  logic signed [HIGH_W-1:0] lower_im_y_high_r;
  logic signed [PART_W-1:0] upper_re_x_low_r;
  logic signed [PART_W-1:0] upper_re_y_low_r;
  logic signed [PART_W-1:0] upper_im_x_low_r;
  logic signed [PART_W-1:0] upper_im_y_low_r;
  logic signed [PART_W-1:0] lower_re_x_low_r;
  logic signed [PART_W-1:0] lower_re_y_low_r;
  logic signed [PART_W-1:0] lower_im_x_low_r;
  logic signed [PART_W-1:0] lower_im_y_low_r;

  always_ff @(posedge i_clk) begin
    upper_re_x_high_r <= high_of(c_re_x_re_r) + high_of(c_im_x_im_r);
    upper_re_y_high_r <= high_of(s_re_y_re_r) + high_of(s_im_y_im_r);
    upper_im_x_high_r <= high_of(c_re_x_im_r) - high_of(c_im_x_re_r);
    upper_im_y_high_r <= high_of(s_re_y_im_r) - high_of(s_im_y_re_r);
    lower_re_x_high_r <= high_of(s_re_x_re_r) - high_of(s_im_x_im_r);
    lower_re_y_high_r <= high_of(c_re_y_re_r) - high_of(c_im_y_im_r);
    lower_im_x_high_r <= high_of(s_re_x_im_r) + high_of(s_im_x_re_r);
    lower_im_y_high_r <= high_of(c_re_y_im_r) + high_of(c_im_y_re_r);
    upper_re_x_low_r  <= low_of(c_re_x_re_r) + low_of(c_im_x_im_r);
    upper_re_y_low_r  <= low_of(s_re_y_re_r) + low_of(s_im_y_im_r);
    upper_im_x_low_r  <= low_of(c_re_x_im_r) - low_of(c_im_x_re_r);
    upper_im_y_low_r  <= low_of(s_re_y_im_r) - low_of(s_im_y_re_r);
    lower_re_x_low_r  <= low_of(s_re_x_re_r) - low_of(s_im_x_im_r);
    lower_re_y_low_r  <= low_of(c_re_y_re_r) - low_of(c_im_y_im_r);
    lower_im_x_low_r  <= low_of(s_re_x_im_r) + low_of(s_im_x_re_r);
    lower_im_y_low_r  <= low_of(c_re_y_im_r) + low_of(c_im_y_re_r);
  end

  // the carries of the pair sums move into the high parts
  logic signed [HIGH_W-1:0] upper_re_high_r;
  logic signed [HIGH_W-1:0] upper_im_high_r;
  logic signed [HIGH_W-1:0] lower_re_high_r;
  logic signed [HIGH_W-1:0] lower_im_high_r;
  logic signed [PART_W-1:0] upper_re_low_r;
  logic signed [PART_W-1:0] upper_im_low_r;
  logic signed [PART_W-1:0] lower_re_low_r;
  logic signed [PART_W-1:0] lower_im_low_r;

  always_ff @(posedge i_clk) begin
    upper_re_high_r <= upper_re_x_high_r + carry_of(upper_re_x_low_r) + upper_re_y_high_r + carry_of(upper_re_y_low_r);
    upper_im_high_r <= upper_im_x_high_r + carry_of(upper_im_x_low_r) + upper_im_y_high_r + carry_of(upper_im_y_low_r);
    lower_re_high_r <= lower_re_y_high_r + carry_of(lower_re_y_low_r) - lower_re_x_high_r - carry_of(lower_re_x_low_r);
    lower_im_high_r <= lower_im_y_high_r + carry_of(lower_im_y_low_r) - lower_im_x_high_r - carry_of(lower_im_x_low_r);
    upper_re_low_r  <= rest_of(upper_re_x_low_r) + rest_of(upper_re_y_low_r);
    upper_im_low_r  <= rest_of(upper_im_x_low_r) + rest_of(upper_im_y_low_r);
    lower_re_low_r  <= rest_of(lower_re_y_low_r) - rest_of(lower_re_x_low_r);
    lower_im_low_r  <= rest_of(lower_im_y_low_r) - rest_of(lower_im_x_low_r);
  end

  // The round stage adds the low part under its own rounding constant, so
  // only the high part and the carry out of the low part take a carry chain.
  function automatic logic signed [SUM_W-1:0] joined(input logic signed [HIGH_W-1:0] high,
                                                     input logic signed [PART_W-1:0] low);
    return (SUM_W'(high) <<< LOW_W) + SUM_W'(low);
  endfunction

  hsd_sqr_round #(
      .IN_W(SUM_W)
  ) u_round (
      .i_clk     (i_clk),
      .i_upper_re(joined(upper_re_high_r, upper_re_low_r)),
      .i_upper_im(joined(upper_im_high_r, upper_im_low_r)),
      .i_lower_re(joined(lower_re_high_r, lower_re_low_r)),
      .i_lower_im(joined(lower_im_high_r, lower_im_low_r)),
      .o_upper   (o_upper),
      .o_lower   (o_lower),
      .o_overflow(o_overflow)
  );

`ifndef SYNTHESIS
  function automatic logic rotation_kept(input coef_t c, input coef_t s, input elem_t upper_in, input elem_t lower_in,
                                         input elem_t upper_out, input elem_t lower_out);
    real gain;
    gain = real'(int'(c.re)) * real'(int'(c.re)) + real'(int'(c.im)) * real'(int'(c.im)) +
        real'(int'(s.re)) * real'(int'(s.re)) + real'(int'(s.im)) * real'(int'(s.im));
    return pair_energy_kept(gain, elem_energy(upper_in) + elem_energy(lower_in), upper_out, lower_out);
  endfunction

  logic input_known;

  assign input_known = !$isunknown({i_c, i_s, i_upper, i_lower});

  property p_rot_complex_energy;
    @(posedge i_clk) input_known |-> ##ROT_COMPLEX_DEPTH o_overflow || rotation_kept(
        $past(
            i_c, ROT_COMPLEX_DEPTH
        ),
        $past(
            i_s, ROT_COMPLEX_DEPTH
        ),
        $past(
            i_upper, ROT_COMPLEX_DEPTH
        ),
        $past(
            i_lower, ROT_COMPLEX_DEPTH
        ),
        o_upper,
        o_lower
    );
  endproperty
  a_rot_complex_energy :
  assert property (p_rot_complex_energy);
`endif

endmodule
