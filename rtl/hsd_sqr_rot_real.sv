module hsd_sqr_rot_real
  import hsd_sqr_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [COEF_W-1:0] i_c,
    input  logic signed [COEF_W-1:0] i_s,
    input  elem_t                    i_upper,
    input  elem_t                    i_lower,
    output elem_t                    o_upper,
    output elem_t                    o_lower,
    output logic                     o_overflow
);

  localparam int SUM_W = PROD_W + 2;

  logic signed [PROD_W-1:0] c_x_re_r;
  logic signed [PROD_W-1:0] c_x_im_r;
  logic signed [PROD_W-1:0] s_y_re_r;
  logic signed [PROD_W-1:0] s_y_im_r;
  logic signed [PROD_W-1:0] s_x_re_r;
  logic signed [PROD_W-1:0] s_x_im_r;
  logic signed [PROD_W-1:0] c_y_re_r;
  logic signed [PROD_W-1:0] c_y_im_r;

  always_ff @(posedge i_clk) begin
    c_x_re_r <= i_c * i_upper.re;
    c_x_im_r <= i_c * i_upper.im;
    s_y_re_r <= i_s * i_lower.re;
    s_y_im_r <= i_s * i_lower.im;
    s_x_re_r <= i_s * i_upper.re;
    s_x_im_r <= i_s * i_upper.im;
    c_y_re_r <= i_c * i_lower.re;
    c_y_im_r <= i_c * i_lower.im;
  end

  // c x + s y and c y - s x
  logic signed [SUM_W-1:0] upper_re_r;
  logic signed [SUM_W-1:0] upper_im_r;
  logic signed [SUM_W-1:0] lower_re_r;
  logic signed [SUM_W-1:0] lower_im_r;

  always_ff @(posedge i_clk) begin
    upper_re_r <= SUM_W'(c_x_re_r) + SUM_W'(s_y_re_r);
    upper_im_r <= SUM_W'(c_x_im_r) + SUM_W'(s_y_im_r);
    lower_re_r <= SUM_W'(c_y_re_r) - SUM_W'(s_x_re_r);
    lower_im_r <= SUM_W'(c_y_im_r) - SUM_W'(s_x_im_r);
  end

  hsd_sqr_round #(
      .IN_W(SUM_W)
  ) u_round (
      .i_clk     (i_clk),
      .i_upper_re(upper_re_r),
      .i_upper_im(upper_im_r),
      .i_lower_re(lower_re_r),
      .i_lower_im(lower_im_r),
      .o_upper   (o_upper),
      .o_lower   (o_lower),
      .o_overflow(o_overflow)
  );

`ifndef SYNTHESIS
  function automatic logic rotation_kept(input logic signed [COEF_W-1:0] c, input logic signed [COEF_W-1:0] s,
                                         input elem_t upper_in, input elem_t lower_in, input elem_t upper_out,
                                         input elem_t lower_out);
    real gain;
    gain = real'(int'(c)) * real'(int'(c)) + real'(int'(s)) * real'(int'(s));
    return pair_energy_kept(gain, elem_energy(upper_in) + elem_energy(lower_in), upper_out, lower_out);
  endfunction

  logic input_known;

  assign input_known = !$isunknown({i_c, i_s, i_upper, i_lower});

  property p_rot_real_energy;
    @(posedge i_clk) input_known |-> ##ROT_REAL_DEPTH o_overflow || rotation_kept(
        $past(
            i_c, ROT_REAL_DEPTH
        ),
        $past(
            i_s, ROT_REAL_DEPTH
        ),
        $past(
            i_upper, ROT_REAL_DEPTH
        ),
        $past(
            i_lower, ROT_REAL_DEPTH
        ),
        o_upper,
        o_lower
    );
  endproperty
  a_rot_real_energy :
  assert property (p_rot_real_energy);
`endif

endmodule
