module hsd_enum
  import hsd_pkg::*;
  import hsd_kbest_pkg::path_t;
#(
    parameter int LEVEL    = 0,
    // verilator lint_off VARHIDDEN
    // reduced builds override the package sizes here
    parameter int N_STREAM = hsd_pkg::N_STREAM,
    parameter int K_BEST   = hsd_pkg::K_BEST,
    parameter int PAM_MAX  = hsd_pkg::PAM_MAX
    // verilator lint_on VARHIDDEN
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_freeze,
    input  logic                        i_valid,
    input  survivor_t      [K_BEST-1:0] i_parents,
    input  level_row_t                  i_row,
    input  logic                        i_overflow,
    output logic                        o_valid,
    output child_list_t    [K_BEST-1:0] o_lists,
    output path_t          [K_BEST-1:0] o_paths,
    output logic           [  PD_W-1:0] o_r2x8,
    output level_apriori_t              o_apriori,
    output logic                        o_overflow
);

  // decided columns that interfere with this level
  localparam int COLUMNS = LEVEL / 2;
  localparam bit IMAG = (LEVEL % 2) == 1;
  localparam int OPERANDS = 2 * (N_STREAM - 1) + 1;
  localparam int TREE_LEVELS = $clog2(OPERANDS);
  localparam int LEAVES = 1 << TREE_LEVELS;
  localparam int SUM_STAGES = 2;
  localparam int GROUP = (LEAVES + 1) / 2;
  localparam int BITS_MAX = $clog2(PAM_MAX);

  // widths
  localparam int PROD_W = REFF_W + SYM_W + 1;
  localparam int ACC_W = PROD_W + TREE_LEVELS;
  localparam int CENTER_W = B_W + RECIP_MANT_W + 1;
  localparam int CENTER_SHIFT = 13;
  localparam int QUOT_W = CENTER_W - CENTER_SHIFT;
  localparam int RS_W = REFF_W + SYM_W + 1;
  localparam int ERR_W = RS_W + 1;
  localparam int MAG_W = ERR_W - 1;
  localparam int HALF_W = PD_W / 2;
  localparam int CLAMP_W = HALF_W + 1;
  localparam int COUNT_W = SYM_W;

  // split operands of the products at stages 10 and 11
  localparam int R_LOW_W = HALF_W / 2;
  localparam int R_HIGH_W = HALF_W - R_LOW_W;
  localparam int A_LOW_W = (CLAMP_W + 1) / 2;
  localparam int A_HIGH_W = CLAMP_W - A_LOW_W;

  localparam logic [CLAMP_W-1:0] MAG_LIMIT = CLAMP_W'(1) << HALF_W;

  // stage numbers, counted in registers after the pad
  localparam int ST_PROD = 1;
  localparam int ST_TREE = ST_PROD + SUM_STAGES;
  localparam int ST_SAT = ST_TREE + 1;
  localparam int ST_CENTER = ST_SAT + 1;
  localparam int ST_SLICE = ST_CENTER + 1;
  localparam int ST_RS = ST_SLICE + 1;
  localparam int ST_ERR = ST_RS + 1;
  localparam int ST_CORR = ST_ERR + 1;
  localparam int ST_ABS = ST_CORR + 1;
  localparam int ST_SQ = ST_ABS + 1;
  localparam int LIST_STAGES = 7;
  localparam int ST_LAST = ST_SQ + LIST_STAGES;
  localparam int PAD = ENUM_DEPTH - ST_LAST;

  if (PAD < 1) begin : g_bad_depth
    $error("hsd_enum: pipeline does not fit ENUM_DEPTH");
  end
  if (N_STREAM < 1 || N_STREAM > hsd_pkg::N_STREAM || LEVEL < 0 || LEVEL >= 2 * N_STREAM) begin : g_bad_level
    $error("hsd_enum: LEVEL or N_STREAM out of range");
  end
  if (K_BEST < 2 || K_BEST > hsd_pkg::K_BEST || PAM_MAX < 2 || PAM_MAX > hsd_pkg::PAM_MAX) begin : g_bad_size
    $error("hsd_enum: K_BEST or PAM_MAX out of range");
  end
  if (PD_W % 2 != 0 || REFF_W <= HALF_W) begin : g_bad_width
    $error("hsd_enum: distance width must be even and below twice the R width");
  end

  // tap k holds the tone after k registers, tap 0 is the input
  localparam int TAPS = ENUM_DEPTH + 1;

  logic       [ENUM_DEPTH-1:0] valid_r;
  logic       [ENUM_DEPTH-1:0] overflow_r;
  level_row_t                  row_r        [ENUM_DEPTH];
  survivor_t  [    K_BEST-1:0] parents_r    [ENUM_DEPTH];
  logic       [      TAPS-1:0] valid_tap;
  logic       [      TAPS-1:0] overflow_tap;
  level_row_t                  row_tap      [      TAPS];
  survivor_t  [    K_BEST-1:0] parents_tap  [      TAPS];
  logic                        saturated;

  always_comb begin
    valid_tap[0] = i_valid;
    overflow_tap[0] = i_overflow;
    row_tap[0] = i_row;
    parents_tap[0] = i_parents;
    for (int tap = 1; tap < TAPS; tap++) begin
      valid_tap[tap] = valid_r[tap-1];
      overflow_tap[tap] = overflow_r[tap-1];
      row_tap[tap] = row_r[tap-1];
      parents_tap[tap] = parents_r[tap-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else if (!i_freeze) valid_r <= valid_tap[ENUM_DEPTH-1:0];
  end

  // the residual saturation joins the overflow carried in from earlier levels
  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int stage = 0; stage < ENUM_DEPTH; stage++) begin
        if (stage == PAD + ST_SAT - 1) overflow_r[stage] <= overflow_tap[stage] | saturated;
        else overflow_r[stage] <= overflow_tap[stage];
        row_r[stage] <= row_tap[stage];
        parents_r[stage] <= parents_tap[stage];
      end
    end
  end

  // constellation size of the level
  function automatic logic [2:0] axis_bits(input logic [2:0] bits);
    return (bits > 3'(BITS_MAX)) ? 3'(BITS_MAX) : bits;
  endfunction

  function automatic logic signed [SYM_W:0] top_symbol(input logic [2:0] bits);
    return (SYM_W + 1)'((1 << axis_bits(bits)) - 1);
  endfunction

  // The products, the correction and the ray terms read values shared by
  // every parent. Each group of parents reads its own register copy to keep the
  // fan-out within the clock, and the attribute stops synthesis merging them.
  localparam int COPIES = (K_BEST >= 4) ? 4 : 1;
  localparam int PARENTS_PER_COPY = (K_BEST + COPIES - 1) / COPIES;

  (* dont_touch = "true" *) reff_cplx_t [hsd_pkg::N_STREAM-2:0] offdiag_copy_r[COPIES];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int copy = 0; copy < COPIES; copy++) offdiag_copy_r[copy] <= row_tap[PAD+ST_PROD-2].r_off;
    end
  end

  // decided symbols with their signs folded in, one stage ahead of the products
  logic signed [SYM_W:0] factor_nxt[K_BEST][LEAVES];
  logic signed [SYM_W:0] factor_r  [K_BEST][LEAVES];

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      for (int node = 0; node < LEAVES; node++) factor_nxt[parent][node] = '0;
      for (int column = 0; column < COLUMNS; column++) begin
        logic signed [SYM_W:0] symbol_re;
        logic signed [SYM_W:0] symbol_im;
        symbol_re = (SYM_W + 1)'($signed(parents_tap[PAD+ST_PROD-2][parent].path[2*(COLUMNS-1-column)]));
        symbol_im = (SYM_W + 1)'($signed(parents_tap[PAD+ST_PROD-2][parent].path[2*(COLUMNS-1-column)+1]));
        factor_nxt[parent][1+2*column] = IMAG ? -symbol_im : -symbol_re;
        factor_nxt[parent][2+2*column] = IMAG ? -symbol_re : symbol_im;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) factor_r <= factor_nxt;
  end

  // interference products, z as the first operand, then two sums of half the operands and their total
  for (genvar tree = 0; tree <= SUM_STAGES; tree++) begin : g_sum
    localparam int NODES = (tree == 0) ? LEAVES : (tree == 1) ? 2 : 1;

    logic signed [ACC_W-1:0] node_nxt[K_BEST][NODES];
    logic signed [ACC_W-1:0] node_r  [K_BEST][NODES];

    if (tree == 0) begin : g_leaf
      localparam int TAP = PAD + ST_PROD - 1;

      always_comb begin
        for (int parent = 0; parent < K_BEST; parent++) begin
          for (int node = 0; node < NODES; node++) node_nxt[parent][node] = '0;
          node_nxt[parent][0] = ACC_W'(row_tap[TAP].z);
          for (int column = 0; column < COLUMNS; column++) begin
            logic signed [PROD_W-1:0] product_re;
            logic signed [PROD_W-1:0] product_im;
            product_re = offdiag_copy_r[parent/PARENTS_PER_COPY][column].re * factor_r[parent][1+2*column];
            product_im = offdiag_copy_r[parent/PARENTS_PER_COPY][column].im * factor_r[parent][2+2*column];
            node_nxt[parent][1+2*column] = ACC_W'(product_re);
            node_nxt[parent][2+2*column] = ACC_W'(product_im);
          end
        end
      end
    end else if (tree == 1) begin : g_group
      always_comb begin
        for (int parent = 0; parent < K_BEST; parent++) begin
          for (int node = 0; node < NODES; node++) begin
            node_nxt[parent][node] = '0;
            for (int leaf = node * GROUP; leaf < (node + 1) * GROUP && leaf < LEAVES; leaf++) begin
              node_nxt[parent][node] = node_nxt[parent][node] + g_sum[0].node_r[parent][leaf];
            end
          end
        end
      end
    end else begin : g_total
      always_comb begin
        for (int parent = 0; parent < K_BEST; parent++) begin
          node_nxt[parent][0] = g_sum[1].node_r[parent][0] + g_sum[1].node_r[parent][1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_freeze) node_r <= node_nxt;
    end
  end

  function automatic logic [K_BEST-1:0] parent_valid(input survivor_t [K_BEST-1:0] parents);
    for (int parent = 0; parent < K_BEST; parent++) parent_valid[parent] = parents[parent].valid;
  endfunction

  // residual b
  logic signed [B_W-1:0] sat_resid_nxt[K_BEST];
  logic signed [B_W-1:0] sat_resid_r[K_BEST];
  logic [K_BEST-1:0] sat_hit;

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic signed [ACC_W-1:0] sum;
      sum = g_sum[SUM_STAGES].node_r[parent][0];
      sat_hit[parent] = 1'b0;
      if (sum > ACC_W'(2 ** (B_W - 1) - 1)) begin
        sat_resid_nxt[parent] = B_W'(2 ** (B_W - 1) - 1);
        sat_hit[parent] = 1'b1;
      end else if (sum < -ACC_W'(2 ** (B_W - 1))) begin
        sat_resid_nxt[parent] = {1'b1, {(B_W - 1) {1'b0}}};
        sat_hit[parent] = 1'b1;
      end else begin
        sat_resid_nxt[parent] = B_W'(sum);
      end
    end
    saturated = valid_tap[PAD+ST_SAT-1] && |(sat_hit & parent_valid(parents_tap[PAD+ST_SAT-1]));
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) sat_resid_r <= sat_resid_nxt;
  end

  // center estimate b * m
  logic signed [    CENTER_W-1:0] center_prod_nxt       [K_BEST];
  logic signed [    CENTER_W-1:0] center_prod_r         [K_BEST];
  logic signed [         B_W-1:0] center_resid_r        [K_BEST];

  (* dont_touch = "true" *)logic        [RECIP_MANT_W-1:0] center_mantissa_copy_r[COPIES];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int copy = 0; copy < COPIES; copy++) center_mantissa_copy_r[copy] <= row_tap[PAD+ST_CENTER-2].inv_r.mantissa;
    end
  end

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      center_prod_nxt[parent] = sat_resid_r[parent] * $signed({1'b0, center_mantissa_copy_r[parent/PARENTS_PER_COPY]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      center_prod_r  <= center_prod_nxt;
      center_resid_r <= sat_resid_r;
    end
  end

  // slice to the nearest symbol inside the constellation
  logic signed [SYM_W-1:0] slice_symbol_nxt[K_BEST];
  logic signed [SYM_W-1:0] slice_symbol_r  [K_BEST];
  logic signed [  B_W-1:0] slice_resid_r   [K_BEST];

  always_comb begin
    logic [2:0] bits;
    logic [INVR_EXP_W-1:0] exponent;
    logic signed [QUOT_W-1:0] half;
    bits = axis_bits(row_tap[PAD+ST_SLICE-1].cfg.bits);
    exponent = row_tap[PAD+ST_SLICE-1].inv_r.exponent;
    half = (bits == 0) ? '0 : QUOT_W'(1) << (bits - 1);
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic signed [QUOT_W-1:0] quot;
      quot = QUOT_W'(center_prod_r[parent] >>> (exponent + 6'(CENTER_SHIFT)));
      if (quot >= half) quot = half - 1'b1;
      else if (quot < -half) quot = -half;
      slice_symbol_nxt[parent] = (bits == 0) ? '0 : {quot[SYM_W-2:0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      slice_symbol_r <= slice_symbol_nxt;
      slice_resid_r  <= center_resid_r;
    end
  end

  // R * s0
  logic signed [ RS_W-1:0] rs_prod_nxt[K_BEST];
  logic signed [ RS_W-1:0] rs_prod_r  [K_BEST];
  logic signed [SYM_W-1:0] rs_symbol_r[K_BEST];
  logic signed [  B_W-1:0] rs_resid_r [K_BEST];

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      rs_prod_nxt[parent] = $signed({1'b0, row_tap[PAD+ST_RS-1].r_diag}) * slice_symbol_r[parent];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      rs_prod_r   <= rs_prod_nxt;
      rs_symbol_r <= slice_symbol_r;
      rs_resid_r  <= slice_resid_r;
    end
  end

  // e0 = b - R * s0
  logic signed [ERR_W-1:0] err_error_nxt[K_BEST];
  logic signed [ERR_W-1:0] err_error_r  [K_BEST];
  logic signed [SYM_W-1:0] err_symbol_r [K_BEST];

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      err_error_nxt[parent] = ERR_W'(rs_resid_r[parent]) - ERR_W'(rs_prod_r[parent]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      err_error_r  <= err_error_nxt;
      err_symbol_r <= rs_symbol_r;
    end
  end

  // one step toward the center when the slice missed it
  logic signed [ERR_W-1:0] corr_error_nxt [K_BEST];
  logic signed [SYM_W-1:0] corr_symbol_nxt[K_BEST];
  logic signed [ERR_W-1:0] corr_error_r   [K_BEST];
  logic signed [SYM_W-1:0] corr_symbol_r  [K_BEST];

  (* dont_touch = "true" *) logic [REFF_W-1:0] corr_diag_copy_r[COPIES];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int copy = 0; copy < COPIES; copy++) corr_diag_copy_r[copy] <= row_tap[PAD+ST_CORR-2].r_diag;
    end
  end

  always_comb begin
    logic signed [SYM_W:0] top;
    top = top_symbol(row_tap[PAD+ST_CORR-1].cfg.bits);
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic signed [ERR_W-1:0] r_diag;
      logic signed [ERR_W-1:0] error;
      logic signed [  SYM_W:0] symbol;
      r_diag = ERR_W'(corr_diag_copy_r[parent/PARENTS_PER_COPY]);
      error = err_error_r[parent];
      symbol = (SYM_W + 1)'(err_symbol_r[parent]);
      corr_error_nxt[parent] = error;
      corr_symbol_nxt[parent] = err_symbol_r[parent];
      if (error > r_diag && symbol < top) begin
        corr_error_nxt[parent]  = error - 2 * r_diag;
        corr_symbol_nxt[parent] = err_symbol_r[parent] + SYM_W'(2);
      end else if (error < -r_diag && symbol > -top) begin
        corr_error_nxt[parent]  = error + 2 * r_diag;
        corr_symbol_nxt[parent] = err_symbol_r[parent] - SYM_W'(2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      corr_error_r  <= corr_error_nxt;
      corr_symbol_r <= corr_symbol_nxt;
    end
  end

  // bounded |e0|, direction, ray lengths and the partial products of R^2
  logic        [         CLAMP_W-1:0] abs_mag_nxt         [K_BEST];
  logic        [          K_BEST-1:0] abs_up_nxt;
  logic        [          KIDX_W-1:0] abs_toward_count_nxt[K_BEST];
  logic        [          KIDX_W-1:0] abs_away_count_nxt  [K_BEST];
  logic        [          K_BEST-1:0] abs_clamp_nxt;
  logic        [         CLAMP_W-1:0] abs_mag_r           [K_BEST];
  logic        [          K_BEST-1:0] abs_up_r;
  logic        [          KIDX_W-1:0] abs_toward_count_r  [K_BEST];
  logic        [          KIDX_W-1:0] abs_away_count_r    [K_BEST];
  logic        [          K_BEST-1:0] abs_clamp_r;
  logic signed [           SYM_W-1:0] abs_symbol_r        [K_BEST];
  logic        [        R_HIGH_W-1:0] abs_r_high;
  logic        [         R_LOW_W-1:0] abs_r_low;
  logic        [      2*R_HIGH_W-1:0] abs_r2_high_r;
  logic        [R_HIGH_W+R_LOW_W-1:0] abs_r2_middle_r;
  logic        [       2*R_LOW_W-1:0] abs_r2_low_r;
  logic                               abs_large_r;

  function automatic logic [KIDX_W-1:0] count_cap(input logic [COUNT_W-1:0] count);
    return (count > COUNT_W'(K_BEST - 1)) ? KIDX_W'(K_BEST - 1) : KIDX_W'(count);
  endfunction

  always_comb begin
    logic signed [SYM_W:0] top;
    top = top_symbol(row_tap[PAD+ST_ABS-1].cfg.bits);
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic [MAG_W-1:0] magnitude;
      logic signed [SYM_W:0] symbol;
      logic [COUNT_W-1:0] above;
      logic [COUNT_W-1:0] below;
      magnitude = corr_error_r[parent][ERR_W-1] ? MAG_W'(-corr_error_r[parent]) : MAG_W'(corr_error_r[parent]);
      abs_clamp_nxt[parent] = magnitude >= MAG_W'(MAG_LIMIT);
      abs_mag_nxt[parent] = abs_clamp_nxt[parent] ? MAG_LIMIT : CLAMP_W'(magnitude);
      abs_up_nxt[parent] = !corr_error_r[parent][ERR_W-1];
      symbol = (SYM_W + 1)'(corr_symbol_r[parent]);
      above = COUNT_W'((top - symbol) >>> 1);
      below = COUNT_W'((symbol + top) >>> 1);
      abs_toward_count_nxt[parent] = count_cap(abs_up_nxt[parent] ? above : below);
      abs_away_count_nxt[parent] = count_cap(abs_up_nxt[parent] ? below : above);
    end
  end

  assign abs_r_high = row_tap[PAD+ST_ABS-1].r_diag[HALF_W-1:R_LOW_W];
  assign abs_r_low  = row_tap[PAD+ST_ABS-1].r_diag[R_LOW_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      abs_mag_r <= abs_mag_nxt;
      abs_up_r <= abs_up_nxt;
      abs_toward_count_r <= abs_toward_count_nxt;
      abs_away_count_r <= abs_away_count_nxt;
      abs_clamp_r <= abs_clamp_nxt;
      abs_symbol_r <= corr_symbol_r;
      abs_r2_high_r <= abs_r_high * abs_r_high;
      abs_r2_middle_r <= abs_r_high * abs_r_low;
      abs_r2_low_r <= abs_r_low * abs_r_low;
      abs_large_r <= |row_tap[PAD+ST_ABS-1].r_diag[REFF_W-1:HALF_W];
    end
  end

  // partial products of a^2 and R * a, and R^2
  logic        [      2*A_HIGH_W-1:0] sq_square_high_nxt  [K_BEST];
  logic        [A_HIGH_W+A_LOW_W-1:0] sq_square_middle_nxt[K_BEST];
  logic        [       2*A_LOW_W-1:0] sq_square_low_nxt   [K_BEST];
  logic        [ HALF_W+A_HIGH_W-1:0] sq_cross_high_nxt   [K_BEST];
  logic        [  HALF_W+A_LOW_W-1:0] sq_cross_low_nxt    [K_BEST];
  logic        [      2*A_HIGH_W-1:0] sq_square_high_r    [K_BEST];
  logic        [A_HIGH_W+A_LOW_W-1:0] sq_square_middle_r  [K_BEST];
  logic        [       2*A_LOW_W-1:0] sq_square_low_r     [K_BEST];
  logic        [ HALF_W+A_HIGH_W-1:0] sq_cross_high_r     [K_BEST];
  logic        [  HALF_W+A_LOW_W-1:0] sq_cross_low_r      [K_BEST];
  logic        [          K_BEST-1:0] sq_up_r;
  logic        [          KIDX_W-1:0] sq_toward_count_r   [K_BEST];
  logic        [          KIDX_W-1:0] sq_away_count_r     [K_BEST];
  logic        [          K_BEST-1:0] sq_clamp_r;
  logic signed [           SYM_W-1:0] sq_symbol_r         [K_BEST];
  logic        [        2*HALF_W-1:0] sq_r2_r;
  logic                               sq_large_r;

  always_comb begin
    logic [HALF_W-1:0] r_diag;
    r_diag = row_tap[PAD+ST_SQ-1].r_diag[HALF_W-1:0];
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic [A_HIGH_W-1:0] high;
      logic [ A_LOW_W-1:0] low;
      high = abs_mag_r[parent][CLAMP_W-1:A_LOW_W];
      low = abs_mag_r[parent][A_LOW_W-1:0];
      sq_square_high_nxt[parent] = high * high;
      sq_square_middle_nxt[parent] = high * low;
      sq_square_low_nxt[parent] = low * low;
      sq_cross_high_nxt[parent] = r_diag * high;
      sq_cross_low_nxt[parent] = r_diag * low;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      sq_square_high_r <= sq_square_high_nxt;
      sq_square_middle_r <= sq_square_middle_nxt;
      sq_square_low_r <= sq_square_low_nxt;
      sq_cross_high_r <= sq_cross_high_nxt;
      sq_cross_low_r <= sq_cross_low_nxt;
      sq_up_r <= abs_up_r;
      sq_toward_count_r <= abs_toward_count_r;
      sq_away_count_r <= abs_away_count_r;
      sq_clamp_r <= abs_clamp_r;
      sq_symbol_r <= abs_symbol_r;
      sq_r2_r <= ((2 * HALF_W)'(abs_r2_high_r) << (2 * R_LOW_W)) + ((2 * HALF_W)'(abs_r2_middle_r) << (R_LOW_W + 1)) +
          (2 * HALF_W)'(abs_r2_low_r);
      sq_large_r <= abs_large_r;
    end
  end

  hsd_enum_list #(
      .K_BEST  (K_BEST),
      .PAM_MAX (PAM_MAX),
      .PAD     (PAD),
      .ST_ENTRY(ST_SQ),
      .STAGES  (LIST_STAGES),
      .A_LOW_W (A_LOW_W),
      .A_HIGH_W(A_HIGH_W)
  ) u_list (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_freeze          (i_freeze),
      .valid_tap         (valid_tap),
      .row_tap           (row_tap),
      .parents_tap       (parents_tap),
      .sq_square_high_r  (sq_square_high_r),
      .sq_square_middle_r(sq_square_middle_r),
      .sq_square_low_r   (sq_square_low_r),
      .sq_cross_high_r   (sq_cross_high_r),
      .sq_cross_low_r    (sq_cross_low_r),
      .sq_up_r           (sq_up_r),
      .sq_toward_count_r (sq_toward_count_r),
      .sq_away_count_r   (sq_away_count_r),
      .sq_symbol_r       (sq_symbol_r),
      .sq_clamp_r        (sq_clamp_r),
      .sq_r2_r           (sq_r2_r),
      .sq_large_r        (sq_large_r),
      .o_lists           (o_lists),
      .o_apriori         (o_apriori),
      .o_r2x8            (o_r2x8)
  );

  assign o_valid = valid_r[ENUM_DEPTH-1];
  assign o_overflow = overflow_r[ENUM_DEPTH-1];

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      o_paths[parent] = '0;
      for (int level = 0; level < LEVEL; level++) begin
        o_paths[parent][level] = parents_r[ENUM_DEPTH-1][parent].path[level];
      end
    end
  end

`ifndef SYNTHESIS
  logic corrected_inside;

  // the corrected symbol is odd and inside the constellation, 0 on a level without bits
  always_comb begin
    logic [2:0] bits;
    logic signed [SYM_W:0] top;
    bits = axis_bits(row_tap[PAD+ST_CORR].cfg.bits);
    top = top_symbol(bits);
    corrected_inside = 1'b1;
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic signed [SYM_W:0] symbol;
      symbol = (SYM_W + 1)'(corr_symbol_r[parent]);
      if (parents_tap[PAD+ST_CORR][parent].valid) begin
        if (bits == 0 && symbol != '0) corrected_inside = 1'b0;
        if (bits != 0 && (!symbol[0] || symbol > top || symbol < -top)) corrected_inside = 1'b0;
      end
    end
  end

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_tap[PAD+ST_CORR] |-> corrected_inside);
`endif

  // one-expression form
  assert property (@(posedge i_clk) !i_rst_n || !valid_tap[PAD+ST_CORR] || corrected_inside);
`endif

endmodule
