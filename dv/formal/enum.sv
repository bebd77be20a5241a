module formal_enum
  import hsd_pkg::*;
  import hsd_kbest_pkg::path_t;
#(
    parameter int LEVEL    = 0,
    // verilator lint_off VARHIDDEN
    parameter int N_STREAM = 2,
    parameter int K_BEST   = 4,
    parameter int PAM_MAX  = 4,
    parameter int R_MAX_W  = 6,
    parameter int Z_MAX_W  = 9,
    parameter int P_MAX_W  = 3
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_overflow
);

  // the enumerator keeps nothing from one tone to the next, so one tone held at the input stands for all
  logic                    i_freeze;
  logic                    i_valid;
  survivor_t  [K_BEST-1:0] i_parents;
  level_row_t              i_row;

  assign i_freeze = 1'b0;
  assign i_valid  = 1'b1;

  always_ff @(posedge i_clk) begin
    i_parents <= i_parents;
    i_row <= i_row;
  end

  logic                                o_valid;
  child_list_t    [        K_BEST-1:0] o_lists;
  path_t          [        K_BEST-1:0] o_paths;
  logic           [          PD_W-1:0] o_r2x8;
  level_apriori_t                      o_apriori;
  logic                                o_overflow;
  level_apriori_t                      setup_expected;
  logic                                started = 1'b0;
  logic           [$clog2(K_BEST)-1:0] track_r;
  logic                                row_consistent;

  hsd_enum #(
      .LEVEL   (LEVEL),
      .N_STREAM(N_STREAM),
      .K_BEST  (K_BEST),
      .PAM_MAX (PAM_MAX)
  ) dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_freeze  (i_freeze),
      .i_valid   (i_valid),
      .i_parents (i_parents),
      .i_row     (i_row),
      .i_overflow(i_overflow),
      .o_valid   (o_valid),
      .o_lists   (o_lists),
      .o_paths   (o_paths),
      .o_r2x8    (o_r2x8),
      .o_apriori (o_apriori),
      .o_overflow(o_overflow)
  );

  hsd_enum_check #(
      .K_BEST (K_BEST),
      .PAM_MAX(PAM_MAX)
  ) check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_valid  (o_valid),
      .o_lists  (o_lists),
      .o_r2x8   (o_r2x8),
      .o_apriori(o_apriori),
      .i_track  (track_r)
  );

  // the level's setup: below n, w_k = min(|L_k|, 127) * P * 256 and the hard bit is the sign of L_k, zero above
  localparam int BITS_MAX = $clog2(PAM_MAX);

  always_comb begin
    logic [2:0] bits;
    bits = (i_row.cfg.bits > 3'(BITS_MAX)) ? 3'(BITS_MAX) : i_row.cfg.bits;
    setup_expected = '0;
    setup_expected.bits = bits;
    for (int k = 0; k < BITS_AXIS_MAX; k++) begin
      logic signed [LLR_W-1:0] llr;
      logic signed [LLR_W:0] magnitude;
      logic [6:0] size;
      llr = i_row.ap_llr[k];
      magnitude = llr < 0 ? -(LLR_W + 1)'(llr) : (LLR_W + 1)'(llr);
      size = (magnitude > (LLR_W + 1)'(AP_MAG_MAX)) ? 7'(AP_MAG_MAX) : magnitude[6:0];
      if (k < int'(bits)) begin
        setup_expected.hard[k]   = llr < 0;
        setup_expected.weight[k] = WEIGHT_W'(size) * WEIGHT_W'(i_row.ap_product) * WEIGHT_W'(256);
      end
    end
  end

  assert property (@(posedge i_clk) !i_rst_n || !o_valid || o_apriori == setup_expected);

  // inv_r as the rotate stage delivers it: mantissa * 2^-(exponent + 12) within 2^-10 of 1 / r_diag,
  // or the no-channel code for a zero diagonal
  always_comb begin
    logic [RECIP_MANT_W+REFF_W-1:0] product;
    logic [RECIP_MANT_W+REFF_W-1:0] unit;
    logic [RECIP_MANT_W+REFF_W-1:0] slack;
    product = (RECIP_MANT_W + REFF_W)'(i_row.inv_r.mantissa) * (RECIP_MANT_W + REFF_W)'(i_row.r_diag);
    unit = (RECIP_MANT_W + REFF_W)'(1) << (6'(i_row.inv_r.exponent) + 6'd12);
    slack = (RECIP_MANT_W + REFF_W)'(1) << (6'(i_row.inv_r.exponent) + 6'd2);
    if (i_row.r_diag == '0) row_consistent = i_row.inv_r.mantissa == '0 && i_row.inv_r.exponent == 5'd31;
    else
      row_consistent = i_row.inv_r.exponent >= 5'd4 && i_row.inv_r.exponent <= 5'd22 &&
          product + slack >= unit && product <= unit + slack;
  end

  // a narrower diagonal, residual and a priori product keep the products small enough for the solver
  logic row_narrow;

  assign row_narrow = i_row.r_diag < REFF_W'(1 << R_MAX_W) && i_row.z < Z_W'(1 << Z_MAX_W) &&
      i_row.z >= -Z_W'(1 << Z_MAX_W) && i_row.ap_product < AP_PRODUCT_W'(1 << P_MAX_W);

  // the tracked list has no reset and never changes, so the proof covers every choice
  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    track_r <= track_r;
  end

  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_valid || row_consistent);
    assume (!i_valid || row_narrow);
  end

endmodule
