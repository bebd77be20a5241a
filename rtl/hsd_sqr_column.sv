module hsd_sqr_column
  import hsd_pkg::R_W;
  import hsd_sqr_pkg::*;
#(
    parameter int N_RX   = hsd_pkg::N_RX,
    parameter int REMAIN = hsd_pkg::N_STREAM
) (
    input  logic                                      i_clk,
    input  elem_t  [       N_RX-1:0][REMAIN+N_RX-1:0] i_rows,
    input  noise_t                                    i_noise,
    output elem_t  [REMAIN+N_RX-2:0]                  o_row,
    output elem_t  [       N_RX-1:0][REMAIN+N_RX-2:0] o_rows,
    output logic   [        R_W-1:0]                  o_r_diag,
    output logic                                      o_overflow
);

  localparam int LEVELS = $clog2(N_RX);
  localparam int OTHERS = REMAIN + N_RX - 1;
  localparam int COMPLEX_COPIES = coef_copies(OTHERS, COMPLEX_LOADS);
  localparam int REAL_COPIES = coef_copies(OTHERS, REAL_LOADS);
  localparam int NOISE_COPIES = coef_copies(OTHERS, NOISE_LOADS);

  // schedule, in cycles after the input
  localparam int LEAF_AT = 2;
  localparam int ALL_AT = LEAF_AT + LEVELS + 1;
  localparam int PAIR_COEF_IN = LEAF_AT + 1 + RSQRT_DEPTH;
  localparam int STEP_1_AT = PAIR_COEF_IN + SCALE_DEPTH;
  localparam int FINAL_AT = STEP_1_AT + ROT_COMPLEX_DEPTH + (LEVELS - 1) * ROT_REAL_DEPTH;
  localparam int ALL_OUT = ALL_AT + RSQRT_DEPTH;
  localparam int FINAL_COEF_AT = ALL_OUT + SCALE_DEPTH;
  localparam int DEPTH = FINAL_AT + ROT_NOISE_DEPTH;

  if (DEPTH != column_depth(N_RX)) begin : g_depth_check
    $error("column schedule does not match column_depth");
  end

  function automatic int node_level(input int node);
    return LEVELS + 1 - $clog2(node + 1);
  endfunction

  function automatic int step_at(input int level);
    return STEP_1_AT + ROT_COMPLEX_DEPTH + (level - 2) * ROT_REAL_DEPTH;
  endfunction

  // pivot column and squared magnitudes
  elem_t [  N_RX-1:0] pivot;
  logic  [PAIR_W-1:0] norm_r[1:2*N_RX-1];

  for (genvar row = 0; row < N_RX; row++) begin : g_leaf
    logic [2*ELEM_W-1:0] square_re_r;
    logic [2*ELEM_W-1:0] square_im_r;

    assign pivot[row] = i_rows[row][0];

    always_ff @(posedge i_clk) begin
      square_re_r <= pivot[row].re * pivot[row].re;
      square_im_r <= pivot[row].im * pivot[row].im;
      norm_r[N_RX+row] <= PAIR_W'(square_re_r) + PAIR_W'(square_im_r);
    end
  end

  // pair norms, one tree level per cycle
  for (genvar node = 1; node < N_RX; node++) begin : g_node_norm
    always_ff @(posedge i_clk) begin
      norm_r[node] <= norm_r[2*node] + norm_r[2*node+1];
    end
  end

  // full norm with sigma^2 = 4096 nv_eff
  logic   [PAIR_W-1:0] norm_all_r;
  noise_t              noise_at_root;

  hsd_sqr_delay #(
      .WIDTH($bits(noise_t)),
      .DEPTH(ALL_AT - 1)
  ) u_noise_root (
      .i_clk (i_clk),
      .i_data(i_noise),
      .o_data(noise_at_root)
  );

  always_ff @(posedge i_clk) begin
    norm_all_r <= norm_r[1] + (PAIR_W'(noise_at_root.nv_eff) << NV_SQUARE_SHIFT);
  end

  // reciprocal square roots
  logic [RS_Y_W-1:0] rsqrt[1:N_RX-1];
  logic [RS_S_W-1:0] root[1:N_RX-1];
  logic [RS_T_W-1:0] shift[1:N_RX-1];
  logic [RS_Y_W-1:0] rsqrt_all;
  logic [RS_S_W-1:0] root_all;
  logic [RS_T_W-1:0] shift_all;

  for (genvar node = 1; node < N_RX; node++) begin : g_rsqrt
    hsd_sqr_rsqrt #(
        .IN_W(PAIR_W)
    ) u_rsqrt (
        .i_clk  (i_clk),
        .i_value(norm_r[node]),
        .o_rsqrt(rsqrt[node]),
        .o_sqrt (root[node]),
        .o_shift(shift[node])
    );
  end

  hsd_sqr_rsqrt #(
      .IN_W(PAIR_W)
  ) u_rsqrt_all (
      .i_clk  (i_clk),
      .i_value(norm_all_r),
      .o_rsqrt(rsqrt_all),
      .o_sqrt (root_all),
      .o_shift(shift_all)
  );

  // first step coefficients, complex
  elem_t [N_RX-1:0] pivot_late;

  hsd_sqr_delay #(
      .WIDTH(N_RX * $bits(elem_t)),
      .DEPTH(PAIR_COEF_IN)
  ) u_pivot_delay (
      .i_clk (i_clk),
      .i_data(pivot),
      .o_data(pivot_late)
  );

  coef_t [COMPLEX_COPIES-1:0] pair_c[N_RX/2];
  coef_t [COMPLEX_COPIES-1:0] pair_s[N_RX/2];

  for (genvar pair = 0; pair < N_RX / 2; pair++) begin : g_pair_coef
    localparam int NODE = N_RX / 2 + pair;

    logic                                  zero;
    logic [               5:0]             shift_amount;
    logic [COMPLEX_COPIES-1:0][COEF_W-1:0] c_re;
    logic [COMPLEX_COPIES-1:0][COEF_W-1:0] c_im;
    logic [COMPLEX_COPIES-1:0][COEF_W-1:0] s_re;
    logic [COMPLEX_COPIES-1:0][COEF_W-1:0] s_im;

    hsd_sqr_delay #(
        .WIDTH(1),
        .DEPTH(PAIR_COEF_IN - LEAF_AT - 1)
    ) u_zero_delay (
        .i_clk (i_clk),
        .i_data(norm_r[NODE] == '0),
        .o_data(zero)
    );

    assign shift_amount = 6'd20 - 6'(shift[NODE]);

    hsd_sqr_scale #(
        .VALUE_W    (ELEM_W),
        .FORCE_VALUE(COEF_W'(COEF_ONE)),
        .COPIES     (COMPLEX_COPIES)
    ) u_c_re (
        .i_clk  (i_clk),
        .i_value(pivot_late[2*pair].re),
        .i_rsqrt(rsqrt[NODE]),
        .i_shift(shift_amount),
        .i_force(zero),
        .o_coef (c_re)
    );

    hsd_sqr_scale #(
        .VALUE_W(ELEM_W),
        .COPIES (COMPLEX_COPIES)
    ) u_c_im (
        .i_clk  (i_clk),
        .i_value(pivot_late[2*pair].im),
        .i_rsqrt(rsqrt[NODE]),
        .i_shift(shift_amount),
        .i_force(zero),
        .o_coef (c_im)
    );

    hsd_sqr_scale #(
        .VALUE_W(ELEM_W),
        .COPIES (COMPLEX_COPIES)
    ) u_s_re (
        .i_clk  (i_clk),
        .i_value(pivot_late[2*pair+1].re),
        .i_rsqrt(rsqrt[NODE]),
        .i_shift(shift_amount),
        .i_force(zero),
        .o_coef (s_re)
    );

    hsd_sqr_scale #(
        .VALUE_W(ELEM_W),
        .COPIES (COMPLEX_COPIES)
    ) u_s_im (
        .i_clk  (i_clk),
        .i_value(pivot_late[2*pair+1].im),
        .i_rsqrt(rsqrt[NODE]),
        .i_shift(shift_amount),
        .i_force(zero),
        .o_coef (s_im)
    );

    for (genvar copy = 0; copy < COMPLEX_COPIES; copy++) begin : g_copy
      assign pair_c[pair][copy] = '{re: c_re[copy], im: c_im[copy]};
      assign pair_s[pair][copy] = '{re: s_re[copy], im: s_im[copy]};
    end
  end

  // step rows, stage_rows[v] leaves step v
  elem_t [N_RX-1:0][OTHERS-1:0] stage_rows    [LEVELS+1];
  logic  [LEVELS:1]             step_overflow;
  elem_t [N_RX-1:0][OTHERS-1:0] others;

  for (genvar row = 0; row < N_RX; row++) begin : g_others
    assign others[row] = i_rows[row][REMAIN+N_RX-1:1];
  end

  hsd_sqr_delay #(
      .WIDTH(N_RX * OTHERS * $bits(elem_t)),
      .DEPTH(STEP_1_AT)
  ) u_rows_delay (
      .i_clk (i_clk),
      .i_data(others),
      .o_data(stage_rows[0])
  );

  // step 1, complex rotations of row pairs
  logic [N_RX/2-1:0][OTHERS-1:0] pair_overflow;

  for (genvar pair = 0; pair < N_RX / 2; pair++) begin : g_step_1
    for (genvar col = 0; col < OTHERS; col++) begin : g_col
      hsd_sqr_rot_complex u_rot (
          .i_clk     (i_clk),
          .i_c       (pair_c[pair][copy_of(col, OTHERS, COMPLEX_COPIES)]),
          .i_s       (pair_s[pair][copy_of(col, OTHERS, COMPLEX_COPIES)]),
          .i_upper   (stage_rows[0][2*pair][col]),
          .i_lower   (stage_rows[0][2*pair+1][col]),
          .o_upper   (stage_rows[1][2*pair][col]),
          .o_lower   (stage_rows[1][2*pair+1][col]),
          .o_overflow(pair_overflow[pair][col])
      );
    end
  end

  assign step_overflow[1] = |pair_overflow;

  // later steps, real rotations
  for (genvar level = 2; level <= LEVELS; level++) begin : g_step
    localparam int SPAN = 1 << level;
    localparam int HALF = SPAN / 2;
    localparam int FIRST_NODE = N_RX >> level;

    logic [FIRST_NODE-1:0][OTHERS-1:0] node_overflow;

    for (genvar node = FIRST_NODE; node < 2 * FIRST_NODE; node++) begin : g_node
      localparam int COEF_IN = RSQRT_DEPTH + LEAF_AT + level;
      localparam int TOP = node * SPAN - N_RX;

      logic                                        zero;
      logic        [     RS_S_W-1:0]               root_left;
      logic        [     RS_S_W-1:0]               root_right;
      logic        [     RS_T_W-1:0]               shift_left;
      logic        [     RS_T_W-1:0]               shift_right;
      logic signed [     COEF_W-1:0]               coef_c;
      logic signed [     COEF_W-1:0]               coef_s;
      logic        [REAL_COPIES-1:0][2*COEF_W-1:0] coef_late;

      hsd_sqr_delay #(
          .WIDTH(1),
          .DEPTH(COEF_IN - LEAF_AT - level)
      ) u_zero_delay (
          .i_clk (i_clk),
          .i_data(norm_r[node] == '0),
          .o_data(zero)
      );

      hsd_sqr_delay #(
          .WIDTH(2 * (RS_S_W + RS_T_W)),
          .DEPTH(1)
      ) u_child_delay (
          .i_clk (i_clk),
          .i_data({root[2*node], root[2*node+1], shift[2*node], shift[2*node+1]}),
          .o_data({root_left, root_right, shift_left, shift_right})
      );

      hsd_sqr_scale #(
          .VALUE_W    (RS_S_W + 1),
          .FORCE_VALUE(COEF_W'(COEF_ONE))
      ) u_c (
          .i_clk  (i_clk),
          .i_value({1'b0, root_left}),
          .i_rsqrt(rsqrt[node]),
          .i_shift(6'd19 + 6'(shift_left) - 6'(shift[node])),
          .i_force(zero),
          .o_coef (coef_c)
      );

      hsd_sqr_scale #(
          .VALUE_W(RS_S_W + 1)
      ) u_s (
          .i_clk  (i_clk),
          .i_value({1'b0, root_right}),
          .i_rsqrt(rsqrt[node]),
          .i_shift(6'd19 + 6'(shift_right) - 6'(shift[node])),
          .i_force(zero),
          .o_coef (coef_s)
      );

      hsd_sqr_delay #(
          .WIDTH (2 * COEF_W),
          .DEPTH (step_at(level) - COEF_IN - SCALE_DEPTH),
          .COPIES(REAL_COPIES)
      ) u_coef_delay (
          .i_clk (i_clk),
          .i_data({coef_c, coef_s}),
          .o_data(coef_late)
      );

      for (genvar col = 0; col < OTHERS; col++) begin : g_col
        localparam int COPY = copy_of(col, OTHERS, REAL_COPIES);

        hsd_sqr_rot_real u_rot (
            .i_clk     (i_clk),
            .i_c       (coef_late[COPY][2*COEF_W-1:COEF_W]),
            .i_s       (coef_late[COPY][COEF_W-1:0]),
            .i_upper   (stage_rows[level-1][TOP][col]),
            .i_lower   (stage_rows[level-1][TOP+HALF][col]),
            .o_upper   (stage_rows[level][TOP][col]),
            .o_lower   (stage_rows[level][TOP+HALF][col]),
            .o_overflow(node_overflow[node-FIRST_NODE][col])
        );
      end
    end

    // rows already finished in earlier steps
    for (genvar row = 0; row < N_RX; row++) begin : g_hold
      if (row % HALF != 0) begin : g_delay
        hsd_sqr_delay #(
            .WIDTH(OTHERS * $bits(elem_t)),
            .DEPTH(ROT_REAL_DEPTH)
        ) u_hold (
            .i_clk (i_clk),
            .i_data(stage_rows[level-1][row]),
            .o_data(stage_rows[level][row])
        );
      end
    end

    assign step_overflow[level] = |node_overflow;
  end

  // last step against the noise row
  logic        [      RS_S_W-1:0]             root_top;
  logic        [      RS_T_W-1:0]             shift_top;
  logic        [      RS_S_W-1:0]             sigma_mant;
  logic        [      RS_T_W-1:0]             sigma_shift;
  logic signed [      COEF_W-1:0]             final_c;
  logic signed [      COEF_W-1:0]             final_s;
  logic signed [      COEF_W-1:0]             final_s_neg_r;
  logic        [NOISE_COPIES-1:0][COEF_W-1:0] final_c_late;
  logic        [NOISE_COPIES-1:0][COEF_W-1:0] final_s_neg_late;

  hsd_sqr_delay #(
      .WIDTH(RS_S_W + RS_T_W),
      .DEPTH(1)
  ) u_top_delay (
      .i_clk (i_clk),
      .i_data({root[1], shift[1]}),
      .o_data({root_top, shift_top})
  );

  hsd_sqr_delay #(
      .WIDTH(RS_S_W + RS_T_W),
      .DEPTH(ALL_OUT - ALL_AT + 1)
  ) u_sigma_delay (
      .i_clk (i_clk),
      .i_data({noise_at_root.sqrt_mant, noise_at_root.sqrt_shift}),
      .o_data({sigma_mant, sigma_shift})
  );

  hsd_sqr_scale #(
      .VALUE_W(RS_S_W + 1)
  ) u_final_c (
      .i_clk  (i_clk),
      .i_value({1'b0, root_top}),
      .i_rsqrt(rsqrt_all),
      .i_shift(6'd19 + 6'(shift_top) - 6'(shift_all)),
      .i_force(1'b0),
      .o_coef (final_c)
  );

  hsd_sqr_scale #(
      .VALUE_W(RS_S_W + 1)
  ) u_final_s (
      .i_clk  (i_clk),
      .i_value({1'b0, sigma_mant}),
      .i_rsqrt(rsqrt_all),
      .i_shift(6'd23 + 6'(sigma_shift) - 6'(shift_all)),
      .i_force(1'b0),
      .o_coef (final_s)
  );

  always_ff @(posedge i_clk) begin
    final_s_neg_r <= -final_s;
  end

  hsd_sqr_delay #(
      .WIDTH (COEF_W),
      .DEPTH (FINAL_AT - FINAL_COEF_AT),
      .COPIES(NOISE_COPIES)
  ) u_final_c_delay (
      .i_clk (i_clk),
      .i_data(final_c),
      .o_data(final_c_late)
  );

  hsd_sqr_delay #(
      .WIDTH (COEF_W),
      .DEPTH (FINAL_AT - FINAL_COEF_AT - 1),
      .COPIES(NOISE_COPIES)
  ) u_final_s_delay (
      .i_clk (i_clk),
      .i_data(final_s_neg_r),
      .o_data(final_s_neg_late)
  );

  logic [OTHERS-1:0] final_overflow;

  for (genvar col = 0; col < OTHERS; col++) begin : g_final
    localparam int COPY = copy_of(col, OTHERS, NOISE_COPIES);

    hsd_sqr_rot_noise u_rot (
        .i_clk     (i_clk),
        .i_c       (final_c_late[COPY]),
        .i_s_neg   (final_s_neg_late[COPY]),
        .i_upper   (stage_rows[LEVELS][0][col]),
        .o_upper   (o_row[col]),
        .o_lower   (o_rows[N_RX-1][col]),
        .o_overflow(final_overflow[col])
    );
  end

  for (genvar row = 1; row < N_RX; row++) begin : g_final_hold
    hsd_sqr_delay #(
        .WIDTH(OTHERS * $bits(elem_t)),
        .DEPTH(ROT_NOISE_DEPTH)
    ) u_hold (
        .i_clk (i_clk),
        .i_data(stage_rows[LEVELS][row]),
        .o_data(o_rows[row-1])
    );
  end

  // diagonal
  logic [R_W-1:0] r_diag_r;

  always_ff @(posedge i_clk) begin
    r_diag_r <= R_W'(((root_all >> shift_all) + RS_S_W'(1)) >> 1);
  end

  hsd_sqr_delay #(
      .WIDTH(R_W),
      .DEPTH(DEPTH - ALL_OUT - 1)
  ) u_diag_delay (
      .i_clk (i_clk),
      .i_data(r_diag_r),
      .o_data(o_r_diag)
  );

  // overflow of every step, aligned to the output
  logic [LEVELS:1] step_overflow_late;

  for (genvar level = 1; level <= LEVELS; level++) begin : g_overflow
    localparam int DONE_AT = (level == 1) ? STEP_1_AT + ROT_COMPLEX_DEPTH : step_at(level) + ROT_REAL_DEPTH;

    hsd_sqr_delay #(
        .WIDTH(1),
        .DEPTH(DEPTH - DONE_AT)
    ) u_delay (
        .i_clk (i_clk),
        .i_data(step_overflow[level]),
        .o_data(step_overflow_late[level])
    );
  end

  assign o_overflow = |step_overflow_late | |final_overflow;

`ifndef SYNTHESIS
  // n04 of the pivot, |a|^2 over the stored rows and 4096 nv_eff
  function automatic longint pivot_norm(input elem_t [N_RX-1:0][REMAIN+N_RX-1:0] rows, input longint nv_eff);
    longint sum;
    sum = nv_eff << NV_SQUARE_SHIFT;
    for (int row = 0; row < N_RX; row++) begin
      sum += longint'(rows[row][0].re) * longint'(rows[row][0].re) + longint'(rows[row][0].im) * longint'(rows[row][0].im);
    end
    return sum;
  endfunction

  // the root in the noise terms must belong to their nv_eff, or the last rotation is not unitary
  function automatic logic noise_consistent(input noise_t noise);
    real sigma;
    real expected;
    sigma = real'(noise.sqrt_mant) / real'(longint'(1) << (int'(noise.sqrt_shift) + 9));
    expected = $sqrt(real'(noise.nv_eff));
    return noise.nv_eff != '0 && sigma >= expected * (1.0 - 1.0e-4) && sigma <= expected * (1.0 + 1.0e-4);
  endfunction

  // rotations keep the energy of every column but the pivot, where the noise row is zero
  function automatic logic energy_kept(input elem_t [N_RX-1:0][REMAIN+N_RX-1:0] rows_in,
                                       input elem_t [REMAIN+N_RX-2:0] row_done,
                                       input elem_t [N_RX-1:0][REMAIN+N_RX-2:0] rows_out);
    real energy_in;
    real energy_out;
    for (int col = 0; col < OTHERS; col++) begin
      energy_in  = 0.0;
      energy_out = elem_energy(row_done[col]);
      for (int row = 0; row < N_RX; row++) begin
        energy_in += elem_energy(rows_in[row][col+1]);
        energy_out += elem_energy(rows_out[row][col]);
      end
      if ($sqrt(energy_out) > $sqrt(energy_in) * 1.001 + 4.0) return 1'b0;
      if ($sqrt(energy_out) < $sqrt(energy_in) * 0.999 - 4.0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // r_diag = sqrt(n04) / 4 in lsb/4, within its rounding and the rsqrt error
  function automatic logic diagonal_close(input longint norm, input logic [R_W-1:0] r_diag);
    real expected;
    expected = $sqrt(real'(norm)) / 4.0;
    return real'(r_diag) <= expected * (1.0 + 5.0e-5) + 0.5 && real'(r_diag) >= expected * (1.0 - 5.0e-5) - 0.5;
  endfunction

  logic   input_known;
  logic   noise_valid;
  longint norm_in;

  assign input_known = !$isunknown({i_rows, i_noise});
  assign noise_valid = input_known && noise_consistent(i_noise);
  assign norm_in = pivot_norm(i_rows, longint'(i_noise.nv_eff));

  /* verilator lint_off TICKCOUNT */
  property p_column_energy;
    @(posedge i_clk) noise_valid |-> ##DEPTH o_overflow || energy_kept(
        $past(i_rows, DEPTH), o_row, o_rows
    );
  endproperty
  a_column_energy :
  assert property (p_column_energy);

  // below 2^35 the diagonal fits R_W bits
  property p_column_diagonal;
    @(posedge i_clk) input_known && norm_in < (longint'(1) << 35) |-> ##DEPTH diagonal_close(
        $past(norm_in, DEPTH), o_r_diag
    );
  endproperty
  /* verilator lint_on TICKCOUNT */
  a_column_diagonal :
  assert property (p_column_diagonal);
`endif

endmodule
