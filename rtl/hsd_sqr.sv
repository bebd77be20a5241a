module hsd_sqr
  import hsd_pkg::CPLX_W;
  import hsd_pkg::SAMPLE_W;
  import hsd_pkg::NV_W;
  import hsd_pkg::R_W;
  import hsd_pkg::PERM_W;
  import hsd_pkg::record_t;
  import hsd_pkg::recip_t;
  import hsd_sqr_pkg::*;
#(
    parameter int N_RX     = hsd_pkg::N_RX,
    parameter int N_STREAM = hsd_pkg::N_STREAM,
    parameter int TAG_W    = hsd_pkg::SQR_TAG_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic    [N_RX*N_STREAM*CPLX_W-1:0] i_h,
    input  logic    [                NV_W-1:0] i_nv,
    input  logic    [               TAG_W-1:0] i_tag,
    output logic                               o_valid,
    output record_t                            o_record,
    output logic    [               TAG_W-1:0] o_tag,
    output logic                               o_overflow
);

  localparam int SQR_DEPTH = sqr_depth(N_RX, N_STREAM);
  localparam int COL_DEPTH = column_depth(N_RX);
  localparam int NORM_DEPTH = norm_depth(N_RX);
  localparam int COLS = N_STREAM + N_RX;

  if (N_RX != hsd_pkg::N_RX || N_STREAM != hsd_pkg::N_STREAM) begin : g_size_check
    $error("record_t is sized by hsd_pkg, so N_RX and N_STREAM must match it");
  end

  if (N_RX < 2 || N_RX > 8 || (N_RX & (N_RX - 1)) != 0 || N_STREAM > N_RX) begin : g_shape_check
    $error("the rotation tree takes 2, 4 or 8 receive chains and at most as many streams");
  end

  if (SQR_DEPTH > hsd_pkg::SQR_DEPTH_MAX) begin : g_depth_check
    $error("QR depth exceeds its budget");
  end

  // valid and tag pipes
  logic [SQR_DEPTH-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SQR_DEPTH-2:0], i_valid};
    end
  end

  hsd_sqr_delay #(
      .WIDTH(TAG_W),
      .DEPTH(SQR_DEPTH)
  ) u_tag_delay (
      .i_clk (i_clk),
      .i_data(i_tag),
      .o_data(o_tag)
  );

  // input registers, code 0 is read as 1
  logic [N_RX-1:0][N_STREAM-1:0][1:0][SAMPLE_W-1:0] h_r;
  logic [NV_W-1:0] nv_eff_r;

  always_ff @(posedge i_clk) begin
    h_r <= i_h;
    nv_eff_r <= (i_nv == '0) ? NV_W'(1) : i_nv;
  end

  // noise terms and initial norms
  noise_t                            noise_front;
  recip_t                            inv_noise;
  logic   [N_STREAM-1:0][NORM_W-1:0] norm_early;
  logic   [N_STREAM-1:0][NORM_W-1:0] norm_front;

  hsd_sqr_noise u_noise (
      .i_clk      (i_clk),
      .i_nv_eff   (nv_eff_r),
      .o_noise    (noise_front),
      .o_inv_noise(inv_noise)
  );

  hsd_sqr_norm #(
      .N_RX    (N_RX),
      .N_STREAM(N_STREAM)
  ) u_norm (
      .i_clk   (i_clk),
      .i_h     (h_r),
      .i_nv_eff(nv_eff_r),
      .o_norm  (norm_early)
  );

  hsd_sqr_delay #(
      .WIDTH(N_STREAM * NORM_W),
      .DEPTH(NOISE_DEPTH - NORM_DEPTH)
  ) u_norm_delay (
      .i_clk (i_clk),
      .i_data(norm_early),
      .o_data(norm_front)
  );

  // extended rows: 16 h and the unit rows of the q^h block
  elem_t [N_RX-1:0][COLS-1:0] rows_early;
  elem_t [N_RX-1:0][COLS-1:0] rows_front;

  always_comb begin
    for (int row = 0; row < N_RX; row++) begin
      for (int col = 0; col < N_STREAM; col++) begin
        rows_early[row][col].re = ELEM_W'($signed(h_r[row][col][0])) <<< ELEM_FRAC;
        rows_early[row][col].im = ELEM_W'($signed(h_r[row][col][1])) <<< ELEM_FRAC;
      end
      for (int rx = 0; rx < N_RX; rx++) begin
        rows_early[row][N_STREAM+rx].re = (row == rx) ? ELEM_W'(COEF_ONE) : '0;
        rows_early[row][N_STREAM+rx].im = '0;
      end
    end
  end

  hsd_sqr_delay #(
      .WIDTH(N_RX * COLS * $bits(elem_t)),
      .DEPTH(NOISE_DEPTH)
  ) u_rows_delay (
      .i_clk (i_clk),
      .i_data(rows_early),
      .o_data(rows_front)
  );

  carry_t carry_front;

  always_comb begin
    carry_front = '0;
    carry_front.record.inv_noise = inv_noise;
    for (int col = 0; col < N_STREAM; col++) begin
      carry_front.record.perm[col] = PERM_W'(col);
    end
    carry_front.record.noise_var = noise_front.nv_eff;
  end

  // one sort, column and merge per stream
  for (genvar column = 0; column < N_STREAM; column++) begin : g_column
    localparam int REMAIN = N_STREAM - column;
    localparam int WIDTH = REMAIN + N_RX;
    localparam int LAST_SORT = N_STREAM - 2;

    elem_t  [N_RX-1:0][WIDTH-1:0] rows_in;
    carry_t                       carry_in;
    noise_t                       noise;
    elem_t  [N_RX-1:0][WIDTH-1:0] rows_col;
    carry_t                       carry_col;

    if (column == 0) begin : g_first
      assign rows_in  = rows_front;
      assign carry_in = carry_front;

      hsd_sqr_delay #(
          .WIDTH($bits(noise_t)),
          .DEPTH(sort_depth(N_STREAM, 0))
      ) u_noise_delay (
          .i_clk (i_clk),
          .i_data(noise_front),
          .o_data(noise)
      );
    end else begin : g_next
      if (column - 1 < LAST_SORT) begin : g_after_down
        assign rows_in  = g_column[column-1].g_down.rows_next;
        assign carry_in = g_column[column-1].g_down.carry_next;
      end else begin : g_after_keep
        assign rows_in  = g_column[column-1].g_keep.rows_next;
        assign carry_in = g_column[column-1].g_keep.carry_next;
      end

      hsd_sqr_delay #(
          .WIDTH($bits(noise_t)),
          .DEPTH(COL_DEPTH + post_depth(N_STREAM, column - 1) + sort_depth(N_STREAM, column))
      ) u_noise_delay (
          .i_clk (i_clk),
          .i_data(g_column[column-1].noise),
          .o_data(noise)
      );
    end

    // weakest remaining column first
    if (column <= LAST_SORT) begin : g_sort
      logic [REMAIN-1:0][NORM_W-1:0] norm_in;
      // the last sort leaves one norm that no later sort reads
      /* verilator lint_off UNUSEDSIGNAL */
      logic [REMAIN-2:0][NORM_W-1:0] norm_others;
      /* verilator lint_on UNUSEDSIGNAL */

      if (column == 0) begin : g_first
        assign norm_in = norm_front;
      end else begin : g_next
        assign norm_in = g_column[column-1].g_down.norm_next;
      end

      hsd_sqr_sort #(
          .N_RX  (N_RX),
          .COLUMN(column)
      ) u_sort (
          .i_clk  (i_clk),
          .i_rows (rows_in),
          .i_norm (norm_in),
          .i_carry(carry_in),
          .o_rows (rows_col),
          .o_norm (norm_others),
          .o_carry(carry_col)
      );
    end else begin : g_last
      assign rows_col  = rows_in;
      assign carry_col = carry_in;
    end

    // rotations
    elem_t  [WIDTH-2:0]            row_done;
    // the rows left after the last column are not part of the record
    /* verilator lint_off UNUSEDSIGNAL */
    elem_t  [ N_RX-1:0][WIDTH-2:0] rows_done;
    /* verilator lint_on UNUSEDSIGNAL */
    logic   [  R_W-1:0]            r_diag;
    logic                          column_overflow;
    carry_t                        carry_done;
    carry_t                        carry_merged;

    hsd_sqr_column #(
        .N_RX  (N_RX),
        .REMAIN(REMAIN)
    ) u_column (
        .i_clk     (i_clk),
        .i_rows    (rows_col),
        .i_noise   (noise),
        .o_row     (row_done),
        .o_rows    (rows_done),
        .o_r_diag  (r_diag),
        .o_overflow(column_overflow)
    );

    hsd_sqr_delay #(
        .WIDTH($bits(carry_t)),
        .DEPTH(COL_DEPTH)
    ) u_carry_delay (
        .i_clk (i_clk),
        .i_data(carry_col),
        .o_data(carry_done)
    );

    hsd_sqr_merge #(
        .N_RX  (N_RX),
        .COLUMN(column)
    ) u_merge (
        .i_clk     (i_clk),
        .i_row     (row_done),
        .i_r_diag  (r_diag),
        .i_overflow(column_overflow),
        .i_carry   (carry_done),
        .o_carry   (carry_merged)
    );

    // downdated norms for the next sort
    if (column < LAST_SORT) begin : g_down
      logic   [REMAIN-2:0][NORM_W-1:0] norm_done;
      logic   [REMAIN-2:0][NORM_W-1:0] norm_next;
      carry_t                          carry_next;
      elem_t  [  N_RX-1:0][ WIDTH-2:0] rows_next;

      hsd_sqr_delay #(
          .WIDTH((REMAIN - 1) * NORM_W),
          .DEPTH(COL_DEPTH)
      ) u_norm_delay (
          .i_clk (i_clk),
          .i_data(g_sort.norm_others),
          .o_data(norm_done)
      );

      hsd_sqr_downdate #(
          .COUNT(REMAIN - 1)
      ) u_downdate (
          .i_clk (i_clk),
          .i_row (row_done[REMAIN-2:0]),
          .i_norm(norm_done),
          .o_norm(norm_next)
      );

      hsd_sqr_delay #(
          .WIDTH($bits(carry_t)),
          .DEPTH(DOWNDATE_DEPTH - 1)
      ) u_carry_delay (
          .i_clk (i_clk),
          .i_data(carry_merged),
          .o_data(carry_next)
      );

      hsd_sqr_delay #(
          .WIDTH(N_RX * (WIDTH - 1) * $bits(elem_t)),
          .DEPTH(DOWNDATE_DEPTH)
      ) u_rows_delay (
          .i_clk (i_clk),
          .i_data(rows_done),
          .o_data(rows_next)
      );
    end else if (column < N_STREAM - 1) begin : g_keep
      carry_t                       carry_next;
      elem_t  [N_RX-1:0][WIDTH-2:0] rows_next;

      assign carry_next = carry_merged;

      hsd_sqr_delay #(
          .WIDTH(N_RX * (WIDTH - 1) * $bits(elem_t)),
          .DEPTH(1)
      ) u_rows_delay (
          .i_clk (i_clk),
          .i_data(rows_done),
          .o_data(rows_next)
      );
    end else begin : g_end
      carry_t carry_next;

      assign carry_next = carry_merged;
    end
  end

  assign o_valid = valid_r[SQR_DEPTH-1];
  assign o_record = g_column[N_STREAM-1].g_end.carry_next.record;
  assign o_overflow = g_column[N_STREAM-1].g_end.carry_next.overflow;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##SQR_DEPTH o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##SQR_DEPTH !o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_record, o_tag, o_overflow}));

  // code 0 is written as 1
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_record.noise_var != '0);

  for (genvar column = 0; column < N_STREAM; column++) begin : g_record_check
    logic [N_STREAM-1:0] taken;

    for (genvar position = 0; position < N_STREAM; position++) begin : g_taken
      assign taken[position] = o_record.perm[position] == PERM_W'(column);
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_record.r_diag[column] != '0);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(taken));
  end
`endif

`ifndef SYNTHESIS
  // the diagonal of R is real and at least 16
  logic diagonal_positive;

  always_comb begin
    diagonal_positive = 1'b1;
    for (int column = 0; column < N_STREAM; column++) begin
      if (o_record.r_diag[column] < R_W'(16)) diagonal_positive = 1'b0;
    end
  end

`ifndef FORMAL
  a_sqr_diagonal_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> diagonal_positive);
`endif

  // one-expression form
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || diagonal_positive);
`endif

endmodule
