module hsd_sqr_noise
  import hsd_pkg::NV_W;
  import hsd_pkg::RECIP_MANT_W;
  import hsd_pkg::RECIP_EXP_W;
  import hsd_pkg::recip_t;
  import hsd_sqr_pkg::*;
(
    input  logic              i_clk,
    input  logic   [NV_W-1:0] i_nv_eff,
    output noise_t            o_noise,
    output recip_t            o_inv_noise
);

  localparam int SQUARE_W = 2 * RS_Y_W;

  logic [RS_Y_W-1:0] rsqrt;
  logic [RS_S_W-1:0] root;
  logic [RS_T_W-1:0] shift;

  hsd_sqr_rsqrt #(
      .IN_W(NV_RSQRT_W)
  ) u_rsqrt (
      .i_clk  (i_clk),
      .i_value(NV_RSQRT_W'(i_nv_eff)),
      .o_rsqrt(rsqrt),
      .o_sqrt (root),
      .o_shift(shift)
  );

  // 1 / nv_eff = y^2, normalized to 12 bits
  logic   [SQUARE_W-1:0] square_r;
  logic   [  RS_S_W-1:0] root_r;
  logic   [  RS_T_W-1:0] shift_r;
  noise_t                noise_r;
  recip_t                inv_noise_r;

  always_ff @(posedge i_clk) begin
    square_r <= rsqrt * rsqrt;
    root_r   <= root;
    shift_r  <= shift;
  end

  always_ff @(posedge i_clk) begin
    noise_r.sqrt_mant  <= root_r;
    noise_r.sqrt_shift <= shift_r;
    if (square_r[SQUARE_W-1]) begin
      inv_noise_r.mantissa <= RECIP_MANT_W'(square_r >> 24);
      inv_noise_r.exponent <= RECIP_EXP_W'(6'd16 - 6'(2 * shift_r));
    end else begin
      inv_noise_r.mantissa <= RECIP_MANT_W'(square_r >> 23);
      inv_noise_r.exponent <= RECIP_EXP_W'(6'd17 - 6'(2 * shift_r));
    end
  end

  hsd_sqr_delay #(
      .WIDTH(NV_W),
      .DEPTH(NOISE_DEPTH)
  ) u_nv_delay (
      .i_clk (i_clk),
      .i_data(i_nv_eff),
      .o_data(noise_r.nv_eff)
  );

  assign o_noise = noise_r;
  assign o_inv_noise = inv_noise_r;

`ifndef SYNTHESIS
  // recip of 1 / nv_eff, normalized and within the error bounds of the qr chapter
  function automatic logic recip_close(input recip_t recip, input logic [NV_W-1:0] nv_eff);
    real error;
    error = real'(recip.mantissa) * real'(nv_eff) / real'(longint'(1) << (int'(recip.exponent) + 12)) - 1.0;
    return recip.mantissa[RECIP_MANT_W-1] && error >= -1.0 / 2048.0 - 5.0e-5 && error <= 1.6e-5;
  endfunction

  // sqrt(nv_eff) ~ s * 2^(-9 - t)
  function automatic logic sigma_close(input logic [RS_S_W-1:0] mant, input logic [RS_T_W-1:0] exponent,
                                       input logic [NV_W-1:0] nv_eff);
    real sigma;
    real expected;
    sigma = real'(mant) / real'(longint'(1) << (int'(exponent) + 9));
    expected = $sqrt(real'(nv_eff));
    return sigma >= expected * (1.0 - 5.0e-5) && sigma <= expected * (1.0 + 5.0e-5);
  endfunction

  logic input_valid;

  assign input_valid = !$isunknown(i_nv_eff) && i_nv_eff != '0;

  /* verilator lint_off TICKCOUNT */
  property p_noise_recip;
    @(posedge i_clk) input_valid |-> ##NOISE_DEPTH recip_close(
        o_inv_noise, $past(i_nv_eff, NOISE_DEPTH)
    );
  endproperty

  property p_noise_sigma;
    @(posedge i_clk) input_valid |-> ##NOISE_DEPTH o_noise.nv_eff == $past(
        i_nv_eff, NOISE_DEPTH
    ) && sigma_close(
        o_noise.sqrt_mant, o_noise.sqrt_shift, $past(i_nv_eff, NOISE_DEPTH)
    );
  endproperty
  /* verilator lint_on TICKCOUNT */

  a_noise_recip :
  assert property (p_noise_recip);

  a_noise_sigma :
  assert property (p_noise_sigma);
`endif

endmodule
