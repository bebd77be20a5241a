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

  // conj(c) x + conj(s) y and c y - s x
  logic signed [SUM_W-1:0] upper_re_x_r;
  logic signed [SUM_W-1:0] upper_re_y_r;
  logic signed [SUM_W-1:0] upper_im_x_r;
  logic signed [SUM_W-1:0] upper_im_y_r;
  logic signed [SUM_W-1:0] lower_re_x_r;
  logic signed [SUM_W-1:0] lower_re_y_r;
  logic signed [SUM_W-1:0] lower_im_x_r;
  logic signed [SUM_W-1:0] lower_im_y_r;

  always_ff @(posedge i_clk) begin
    upper_re_x_r <= SUM_W'(c_re_x_re_r) + SUM_W'(c_im_x_im_r);
    upper_re_y_r <= SUM_W'(s_re_y_re_r) + SUM_W'(s_im_y_im_r);
    upper_im_x_r <= SUM_W'(c_re_x_im_r) - SUM_W'(c_im_x_re_r);
    upper_im_y_r <= SUM_W'(s_re_y_im_r) - SUM_W'(s_im_y_re_r);
    lower_re_x_r <= SUM_W'(s_re_x_re_r) - SUM_W'(s_im_x_im_r);
    lower_re_y_r <= SUM_W'(c_re_y_re_r) - SUM_W'(c_im_y_im_r);
    lower_im_x_r <= SUM_W'(s_re_x_im_r) + SUM_W'(s_im_x_re_r);
    lower_im_y_r <= SUM_W'(c_re_y_im_r) + SUM_W'(c_im_y_re_r);
  end

  logic signed [SUM_W-1:0] upper_re_r;
  logic signed [SUM_W-1:0] upper_im_r;
  logic signed [SUM_W-1:0] lower_re_r;
  logic signed [SUM_W-1:0] lower_im_r;

  always_ff @(posedge i_clk) begin
    upper_re_r <= upper_re_x_r + upper_re_y_r;
    upper_im_r <= upper_im_x_r + upper_im_y_r;
    lower_re_r <= lower_re_y_r - lower_re_x_r;
    lower_im_r <= lower_im_y_r - lower_im_x_r;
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

endmodule
