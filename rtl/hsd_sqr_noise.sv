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

endmodule
