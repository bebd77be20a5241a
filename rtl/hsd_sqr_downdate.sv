module hsd_sqr_downdate
  import hsd_sqr_pkg::*;
#(
    parameter int COUNT = 1
) (
    input  logic                          i_clk,
    input  elem_t [COUNT-1:0]             i_row,
    input  logic  [COUNT-1:0][NORM_W-1:0] i_norm,
    output logic  [COUNT-1:0][NORM_W-1:0] o_norm
);

  localparam int SQUARE_W = 2 * ELEM_W;

  logic [COUNT-1:0][SQUARE_W-1:0] square_re_r;
  logic [COUNT-1:0][SQUARE_W-1:0] square_im_r;
  logic [COUNT-1:0][NORM_W-1:0] norm_1_r;
  logic [COUNT-1:0][SQUARE_W:0] magnitude_r;
  logic [COUNT-1:0][NORM_W-1:0] norm_2_r;
  logic [COUNT-1:0][NORM_W-1:0] norm_3_r;

  // norm - |r|^2, clamped at zero because cancellation can take it below
  logic [COUNT-1:0] clamp;

  for (genvar col = 0; col < COUNT; col++) begin : g_clamp
    assign clamp[col] = (SQUARE_W + 1)'(norm_2_r[col]) < magnitude_r[col];
  end

  for (genvar col = 0; col < COUNT; col++) begin : g_col
    always_ff @(posedge i_clk) begin
      square_re_r[col] <= i_row[col].re * i_row[col].re;
      square_im_r[col] <= i_row[col].im * i_row[col].im;
      norm_1_r[col] <= i_norm[col];
      magnitude_r[col] <= (SQUARE_W + 1)'(square_re_r[col]) + (SQUARE_W + 1)'(square_im_r[col]);
      norm_2_r[col] <= norm_1_r[col];
      norm_3_r[col] <= clamp[col] ? '0 : NORM_W'((SQUARE_W + 1)'(norm_2_r[col]) - magnitude_r[col]);
    end
  end

  assign o_norm = norm_3_r;

endmodule
