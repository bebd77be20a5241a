module hsd_sqr_merge
  import hsd_pkg::N_STREAM;
  import hsd_pkg::R_W;
  import hsd_pkg::Q_W;
  import hsd_pkg::offdiag_index;
  import hsd_sqr_pkg::*;
#(
    parameter int N_RX   = hsd_pkg::N_RX,
    parameter int COLUMN = 0
) (
    input  logic                              i_clk,
    input  elem_t  [N_STREAM-COLUMN+N_RX-2:0] i_row,
    input  logic   [                 R_W-1:0] i_r_diag,
    input  logic                              i_overflow,
    input  carry_t                            i_carry,
    output carry_t                            o_carry
);

  localparam int OFFDIAG = N_STREAM - COLUMN - 1;
  localparam int ROUND_W = ELEM_W - 1;

  // sat(rnd(x, 2), width) with its overflow flag on top
  function automatic logic [R_W:0] round_sat(input logic signed [ELEM_W-1:0] value, input int width);
    logic signed [ROUND_W-1:0] rounded;
    logic signed [ROUND_W-1:0] high;
    logic signed [ROUND_W-1:0] low;
    rounded = ROUND_W'(((ELEM_W + 1)'(value) + (ELEM_W + 1)'(2)) >>> 2);
    high = ROUND_W'((1 << (width - 1)) - 1);
    low = -ROUND_W'(1 << (width - 1));
    if (rounded > high) round_sat = {1'b1, R_W'(high)};
    else if (rounded < low) round_sat = {1'b1, R_W'(low)};
    else round_sat = {1'b0, R_W'(rounded)};
  endfunction

  carry_t                                carry_r;
  logic   [OFFDIAG+N_RX-1:0][1:0][R_W:0] rounded;
  logic   [OFFDIAG+N_RX-1:0][1:0]        saturated;

  for (genvar col = 0; col < OFFDIAG + N_RX; col++) begin : g_round
    localparam int WIDTH = (col < OFFDIAG) ? R_W : Q_W;

    for (genvar part = 0; part < 2; part++) begin : g_part
      assign rounded[col][part]   = round_sat(part == 0 ? i_row[col].re : i_row[col].im, WIDTH);
      assign saturated[col][part] = rounded[col][part][R_W];
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r <= i_carry;
    carry_r.record.r_diag[COLUMN] <= i_r_diag;
    for (int col = 0; col < OFFDIAG; col++) begin
      carry_r.record.r_offdiag[offdiag_index(COLUMN, COLUMN+1+col)].re <= rounded[col][0][R_W-1:0];
      carry_r.record.r_offdiag[offdiag_index(COLUMN, COLUMN+1+col)].im <= rounded[col][1][R_W-1:0];
    end
    for (int rx = 0; rx < N_RX; rx++) begin
      carry_r.record.qh[COLUMN][rx].re <= rounded[OFFDIAG+rx][0][Q_W-1:0];
      carry_r.record.qh[COLUMN][rx].im <= rounded[OFFDIAG+rx][1][Q_W-1:0];
    end
    carry_r.overflow <= i_carry.overflow | i_overflow | (|saturated);
  end

  assign o_carry = carry_r;

`ifndef SYNTHESIS
  // rnd(x, 2) passes 2^(w-1) - 1 for x >= 2^(w+1) - 2 and passes -2^(w-1) for x < -2^(w+1) - 2
  function automatic logic element_saturates(input elem_t value, input int width);
    return int'(value.re) >= (1 << (width + 1)) - 2 || int'(value.im) >= (1 << (width + 1)) - 2 ||
        int'(value.re) < -(1 << (width + 1)) - 2 || int'(value.im) < -(1 << (width + 1)) - 2;
  endfunction

  function automatic logic row_saturates(input elem_t [OFFDIAG+N_RX-1:0] row);
    for (int col = 0; col < OFFDIAG + N_RX; col++) begin
      if (element_saturates(row[col], (col < OFFDIAG) ? R_W : Q_W)) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic input_known;
  logic overflow_expected;

  assign input_known = !$isunknown({i_row, i_overflow, i_carry});
  assign overflow_expected = i_carry.overflow || i_overflow || row_saturates(i_row);

  property p_merge_overflow;
    @(posedge i_clk) input_known |=> o_carry.overflow == $past(
        overflow_expected
    );
  endproperty
  a_merge_overflow :
  assert property (p_merge_overflow);

  property p_merge_keeps_fields;
    @(posedge i_clk) input_known |=> o_carry.record.perm == $past(
        i_carry.record.perm
    ) && o_carry.record.inv_noise == $past(
        i_carry.record.inv_noise
    );
  endproperty
  a_merge_keeps_fields :
  assert property (p_merge_keeps_fields);
`endif

endmodule
