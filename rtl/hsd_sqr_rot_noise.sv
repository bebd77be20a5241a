module hsd_sqr_rot_noise
  import hsd_sqr_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [COEF_W-1:0] i_c,
    input  logic signed [COEF_W-1:0] i_s_neg,
    input  elem_t                    i_upper,
    output elem_t                    o_upper,
    output elem_t                    o_lower,
    output logic                     o_overflow
);

  // the lower row is zero, so c x and -s x
  logic signed [PROD_W-1:0] c_x_re_r;
  logic signed [PROD_W-1:0] c_x_im_r;
  logic signed [PROD_W-1:0] s_x_re_r;
  logic signed [PROD_W-1:0] s_x_im_r;

  always_ff @(posedge i_clk) begin
    c_x_re_r <= i_c * i_upper.re;
    c_x_im_r <= i_c * i_upper.im;
    s_x_re_r <= i_s_neg * i_upper.re;
    s_x_im_r <= i_s_neg * i_upper.im;
  end

  hsd_sqr_round #(
      .IN_W(PROD_W)
  ) u_round (
      .i_clk     (i_clk),
      .i_upper_re(c_x_re_r),
      .i_upper_im(c_x_im_r),
      .i_lower_re(s_x_re_r),
      .i_lower_im(s_x_im_r),
      .o_upper   (o_upper),
      .o_lower   (o_lower),
      .o_overflow(o_overflow)
  );

`ifndef SYNTHESIS
  // the lower row is zero, so only the upper element enters
  function automatic logic rotation_kept(input logic signed [COEF_W-1:0] c, input logic signed [COEF_W-1:0] s,
                                         input elem_t upper_in, input elem_t upper_out, input elem_t lower_out);
    real gain;
    gain = real'(int'(c)) * real'(int'(c)) + real'(int'(s)) * real'(int'(s));
    return pair_energy_kept(gain, elem_energy(upper_in), upper_out, lower_out);
  endfunction

  logic input_known;

  assign input_known = !$isunknown({i_c, i_s_neg, i_upper});

  property p_rot_noise_energy;
    @(posedge i_clk) input_known |-> ##ROT_NOISE_DEPTH o_overflow || rotation_kept(
        $past(i_c, ROT_NOISE_DEPTH), $past(i_s_neg, ROT_NOISE_DEPTH), $past(i_upper, ROT_NOISE_DEPTH), o_upper, o_lower
    );
  endproperty
  a_rot_noise_energy :
  assert property (p_rot_noise_energy);
`endif

endmodule
