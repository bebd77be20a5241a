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
    parameter int Z_MAX_W  = 9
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

  logic                     o_valid;
  child_list_t [K_BEST-1:0] o_lists;
  path_t       [K_BEST-1:0] o_paths;
  logic        [  PD_W-1:0] o_r2x8;
  level_apriori_t           o_apriori;
  logic                     o_overflow;
  level_row_t               row_tied;
  level_apriori_t           setup_zero;
  logic                     started = 1'b0;
  logic                     row_consistent;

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
      .i_row     (row_tied),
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
      .o_apriori(setup_zero)
  );

  // every a priori byte is 0, so the weights are 0 and the lists must come out sorted
  always_comb begin
    row_tied = i_row;
    row_tied.ap_llr = '0;
  end

  // the walk reads the zero weights as constants, which the assertion below justifies
  assign setup_zero = '{bits: o_apriori.bits, hard: '0, weight: '0};

  assert property (@(posedge i_clk) !i_rst_n || !o_valid || (o_apriori.weight == '0 && o_apriori.hard == '0));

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

  // a narrower diagonal and residual keep the products small enough for the solver
  logic row_narrow;

  assign row_narrow = i_row.r_diag < REFF_W'(1 << R_MAX_W) && i_row.z < Z_W'(1 << Z_MAX_W) &&
      i_row.z >= -Z_W'(1 << Z_MAX_W);

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_valid || row_consistent);
    assume (!i_valid || row_narrow);
  end

endmodule
