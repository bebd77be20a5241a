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

`ifndef SYNTHESIS
  function automatic longint magnitude(input elem_t value);
    return longint'(value.re) * longint'(value.re) + longint'(value.im) * longint'(value.im);
  endfunction

  // max(norm - |r|^2, 0) checked as a sum, so a clamp needs |r|^2 of at least the old norm
  function automatic logic downdate_exact(input logic [COUNT-1:0][NORM_W-1:0] norm_in, input elem_t [COUNT-1:0] row,
                                          input logic [COUNT-1:0][NORM_W-1:0] norm_out);
    for (int col = 0; col < COUNT; col++) begin
      if (norm_out[col] > norm_in[col]) return 1'b0;
      if (norm_out[col] == '0 && longint'(norm_in[col]) > magnitude(row[col])) return 1'b0;
      if (norm_out[col] != '0 && longint'(norm_out[col]) + magnitude(row[col]) != longint'(norm_in[col])) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic input_known;

  assign input_known = !$isunknown({i_row, i_norm});

  property p_downdate_exact;
    @(posedge i_clk) input_known |-> ##DOWNDATE_DEPTH downdate_exact(
        $past(i_norm, DOWNDATE_DEPTH), $past(i_row, DOWNDATE_DEPTH), o_norm
    );
  endproperty
  a_downdate_exact :
  assert property (p_downdate_exact);
`endif

endmodule
