module hsd_sqr_sort
  import hsd_pkg::N_STREAM;
  import hsd_pkg::offdiag_index;
  import hsd_sqr_pkg::*;
#(
    parameter int N_RX   = hsd_pkg::N_RX,
    parameter int COLUMN = 0
) (
    input  logic                                                   i_clk,
    input  elem_t  [           N_RX-1:0][N_STREAM-COLUMN+N_RX-1:0] i_rows,
    input  logic   [N_STREAM-COLUMN-1:0][              NORM_W-1:0] i_norm,
    input  carry_t                                                 i_carry,
    output elem_t  [           N_RX-1:0][N_STREAM-COLUMN+N_RX-1:0] o_rows,
    output logic   [N_STREAM-COLUMN-2:0][              NORM_W-1:0] o_norm,
    output carry_t                                                 o_carry
);

  localparam int REMAIN = N_STREAM - COLUMN;
  localparam int COLS = REMAIN + N_RX;

  // every pairwise comparison, lower position wins a tie
  logic   [REMAIN-1:0][REMAIN-1:0] not_above_r;
  elem_t  [  N_RX-1:0][  COLS-1:0] rows_r;
  logic   [REMAIN-1:0][NORM_W-1:0] norm_r;
  carry_t                          carry_r;

  always_ff @(posedge i_clk) begin
    for (int low = 0; low < REMAIN; low++) begin
      for (int high = 0; high < REMAIN; high++) begin
        not_above_r[low][high] <= (low < high) ? (i_norm[low] <= i_norm[high]) : 1'b0;
      end
    end
    rows_r  <= i_rows;
    norm_r  <= i_norm;
    carry_r <= i_carry;
  end

  // the first position no later position beats, and no earlier one ties
  logic [REMAIN-1:0] pick;
  logic [REMAIN-1:0] shifted;

  always_comb begin
    for (int position = 0; position < REMAIN; position++) begin
      pick[position] = 1'b1;
      for (int other = 0; other < REMAIN; other++) begin
        if (other > position && !not_above_r[position][other]) pick[position] = 1'b0;
        if (other < position && not_above_r[other][position]) pick[position] = 1'b0;
      end
    end
    for (int position = 0; position < REMAIN; position++) begin
      shifted[position] = |(pick >> position);
    end
  end

  // new order: the pick, then the others in their old order
  elem_t  [  N_RX-1:0][  COLS-1:0] rows_sorted;
  logic   [REMAIN-2:0][NORM_W-1:0] norm_others;
  carry_t                          carry_sorted;

  always_comb begin
    rows_sorted  = rows_r;
    carry_sorted = carry_r;
    for (int row = 0; row < N_RX; row++) begin
      rows_sorted[row][0] = '0;
      for (int position = 0; position < REMAIN; position++) begin
        if (pick[position]) rows_sorted[row][0] = rows_r[row][position];
      end
    end
    carry_sorted.record.perm[COLUMN] = '0;
    for (int position = 0; position < REMAIN; position++) begin
      if (pick[position]) begin
        carry_sorted.record.perm[COLUMN] = carry_r.record.perm[COLUMN+position];
      end
    end
    for (int row = 0; row < COLUMN; row++) begin
      carry_sorted.record.r_offdiag[offdiag_index(row, COLUMN)] = '0;
      for (int position = 0; position < REMAIN; position++) begin
        if (pick[position]) begin
          carry_sorted.record.r_offdiag[offdiag_index(row, COLUMN)] =
              carry_r.record.r_offdiag[offdiag_index(row, COLUMN+position)];
        end
      end
    end
    for (int position = 1; position < REMAIN; position++) begin
      norm_others[position-1] = shifted[position] ? norm_r[position-1] : norm_r[position];
      if (shifted[position]) begin
        for (int row = 0; row < N_RX; row++) begin
          rows_sorted[row][position] = rows_r[row][position-1];
        end
        carry_sorted.record.perm[COLUMN+position] = carry_r.record.perm[COLUMN+position-1];
        for (int row = 0; row < COLUMN; row++) begin
          carry_sorted.record.r_offdiag[offdiag_index(row, COLUMN+position)] =
              carry_r.record.r_offdiag[offdiag_index(row, COLUMN+position-1)];
        end
      end
    end
  end

  elem_t  [  N_RX-1:0][  COLS-1:0] rows_out_r;
  logic   [REMAIN-2:0][NORM_W-1:0] norm_out_r;
  carry_t                          carry_out_r;

  always_ff @(posedge i_clk) begin
    rows_out_r  <= rows_sorted;
    norm_out_r  <= norm_others;
    carry_out_r <= carry_sorted;
  end

  assign o_rows  = rows_out_r;
  assign o_norm  = norm_out_r;
  assign o_carry = carry_out_r;

`ifndef SYNTHESIS
  // first position of the smallest norm, found by a plain scan
  function automatic int weakest(input logic [REMAIN-1:0][NORM_W-1:0] norm);
    int best;
    best = 0;
    for (int position = 1; position < REMAIN; position++) begin
      if (norm[position] < norm[best]) best = position;
    end
    return best;
  endfunction

  // each check reads only the fields that its part of the reorder moves
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic front_picked(input logic [REMAIN-1:0][NORM_W-1:0] norm, input carry_t carry_in,
                                        input elem_t [N_RX-1:0][COLS-1:0] rows_in, input carry_t carry_out,
                                        input elem_t [N_RX-1:0][COLS-1:0] rows_out);
    int best;
    best = weakest(norm);
    if (carry_out.record.perm[COLUMN] != carry_in.record.perm[COLUMN+best]) return 1'b0;
    for (int row = 0; row < N_RX; row++) begin
      if (rows_out[row][0] != rows_in[row][best]) return 1'b0;
    end
    for (int row = 0; row < COLUMN; row++) begin
      if (carry_out.record.r_offdiag[offdiag_index(
              row, COLUMN
          )] != carry_in.record.r_offdiag[offdiag_index(
              row, COLUMN+best
          )])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic others_kept(input logic [REMAIN-1:0][NORM_W-1:0] norm, input carry_t carry_in,
                                       input elem_t [N_RX-1:0][COLS-1:0] rows_in,
                                       input logic [REMAIN-2:0][NORM_W-1:0] norm_out, input carry_t carry_out,
                                       input elem_t [N_RX-1:0][COLS-1:0] rows_out);
    int best;
    int slot;
    best = weakest(norm);
    slot = 1;
    for (int position = 0; position < REMAIN; position++) begin
      if (position != best) begin
        if (norm_out[slot-1] != norm[position]) return 1'b0;
        if (carry_out.record.perm[COLUMN+slot] != carry_in.record.perm[COLUMN+position]) return 1'b0;
        for (int row = 0; row < N_RX; row++) begin
          if (rows_out[row][slot] != rows_in[row][position]) return 1'b0;
        end
        for (int row = 0; row < COLUMN; row++) begin
          if (carry_out.record.r_offdiag[offdiag_index(
                  row, COLUMN+slot
              )] != carry_in.record.r_offdiag[offdiag_index(
                  row, COLUMN+position
              )])
            return 1'b0;
        end
        slot++;
      end
    end
    for (int row = 0; row < N_RX; row++) begin
      for (int col = REMAIN; col < COLS; col++) begin
        if (rows_out[row][col] != rows_in[row][col]) return 1'b0;
      end
    end
    for (int position = 0; position < COLUMN; position++) begin
      if (carry_out.record.perm[position] != carry_in.record.perm[position]) return 1'b0;
    end
    return carry_out.overflow == carry_in.overflow && carry_out.record.r_diag == carry_in.record.r_diag &&
        carry_out.record.qh == carry_in.record.qh && carry_out.record.inv_noise == carry_in.record.inv_noise &&
        carry_out.record.noise_var == carry_in.record.noise_var;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic input_known;

  assign input_known = !$isunknown({i_norm, i_carry, i_rows});

  property p_sort_front;
    @(posedge i_clk) input_known |-> ##SORT_DEPTH front_picked(
        $past(i_norm, SORT_DEPTH), $past(i_carry, SORT_DEPTH), $past(i_rows, SORT_DEPTH), o_carry, o_rows
    );
  endproperty
  a_sort_front :
  assert property (p_sort_front);

  property p_sort_others;
    @(posedge i_clk) input_known |-> ##SORT_DEPTH others_kept(
        $past(i_norm, SORT_DEPTH), $past(i_carry, SORT_DEPTH), $past(i_rows, SORT_DEPTH), o_norm, o_carry, o_rows
    );
  endproperty
  a_sort_others :
  assert property (p_sort_others);
`endif

endmodule
