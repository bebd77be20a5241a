module hsd_tree
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // reduced builds override the package sizes here
    parameter int N_STREAM = hsd_pkg::N_STREAM,
    parameter int K_BEST   = hsd_pkg::K_BEST,
    parameter int PAM_MAX  = hsd_pkg::PAM_MAX,
    // verilator lint_on VARHIDDEN
    parameter int SIDE_W   = $bits(llr_side_t)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [2*N_STREAM-1:0] i_freeze,
    input  logic                        i_valid,
    input  level_row_t [2*N_STREAM-1:0] i_rows,
    input  logic       [    SIDE_W-1:0] i_side,
    output logic                        o_valid,
    output survivor_t  [    K_BEST-1:0] o_survivors,
    output logic       [    SIDE_W-1:0] o_side,
    output logic                        o_overflow
);

  localparam int LEVELS = 2 * N_STREAM;

  // the root: one parent at distance 0 with an empty path
  survivor_t [K_BEST-1:0] root;

  always_comb begin
    root = '0;
    root[0].valid = 1'b1;
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int DELAY = level * LEVEL_DEPTH;
    localparam int USED_OFF = level / 2;

    logic                        freeze;
    level_row_t                  row;
    logic                        enum_valid;
    child_list_t    [K_BEST-1:0] enum_lists;
    path_t          [K_BEST-1:0] enum_paths;
    logic           [  PD_W-1:0] enum_r2x8;
    level_apriori_t              enum_apriori;
    logic                        enum_overflow;
    logic                        valid;
    survivor_t      [K_BEST-1:0] survivors;
    logic                        overflow;

    assign freeze = i_freeze[level];

    // row delay, only the columns this level reads; the product comes from the sideband line
    if (DELAY == 0) begin : g_now
      assign row = i_rows[level];
    end else begin : g_delay
      level_cfg_t                                 cfg_r [DELAY];
      logic signed [          Z_W-1:0]            z_r   [DELAY];
      logic        [       REFF_W-1:0]            diag_r[DELAY];
      inv_reff_t                                  inv_r [DELAY];
      logic        [BITS_AXIS_MAX-1:0][LLR_W-1:0] ap_r  [DELAY];

      always_ff @(posedge i_clk) begin
        if (!freeze) begin
          cfg_r[0]  <= i_rows[level].cfg;
          z_r[0]    <= i_rows[level].z;
          diag_r[0] <= i_rows[level].r_diag;
          inv_r[0]  <= i_rows[level].inv_r;
          ap_r[0]   <= i_rows[level].ap_llr;
          for (int stage = 1; stage < DELAY; stage++) begin
            cfg_r[stage]  <= cfg_r[stage-1];
            z_r[stage]    <= z_r[stage-1];
            diag_r[stage] <= diag_r[stage-1];
            inv_r[stage]  <= inv_r[stage-1];
            ap_r[stage]   <= ap_r[stage-1];
          end
        end
      end

      if (USED_OFF == 0) begin : g_no_off
        always_comb begin
          row = '0;
          row.cfg = cfg_r[DELAY-1];
          row.z = z_r[DELAY-1];
          row.r_diag = diag_r[DELAY-1];
          row.inv_r = inv_r[DELAY-1];
          row.ap_llr = ap_r[DELAY-1];
          row.ap_product = g_side[level-1].side_r[LEVEL_DEPTH-1].product;
        end
      end else begin : g_off
        reff_cplx_t [USED_OFF-1:0] off_r[DELAY];

        always_ff @(posedge i_clk) begin
          if (!freeze) begin
            off_r[0] <= i_rows[level].r_off[USED_OFF-1:0];
            for (int stage = 1; stage < DELAY; stage++) off_r[stage] <= off_r[stage-1];
          end
        end

        always_comb begin
          row = '0;
          row.cfg = cfg_r[DELAY-1];
          row.z = z_r[DELAY-1];
          row.r_diag = diag_r[DELAY-1];
          row.inv_r = inv_r[DELAY-1];
          row.ap_llr = ap_r[DELAY-1];
          row.ap_product = g_side[level-1].side_r[LEVEL_DEPTH-1].product;
          row.r_off[USED_OFF-1:0] = off_r[DELAY-1];
        end
      end
    end

    if (level == 0) begin : g_root
      hsd_enum #(
          .LEVEL   (level),
          .N_STREAM(N_STREAM),
          .K_BEST  (K_BEST),
          .PAM_MAX (PAM_MAX)
      ) u_enum (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_freeze  (freeze),
          .i_valid   (i_valid),
          .i_parents (root),
          .i_row     (row),
          .i_overflow(1'b0),
          .o_valid   (enum_valid),
          .o_lists   (enum_lists),
          .o_paths   (enum_paths),
          .o_r2x8    (enum_r2x8),
          .o_apriori (enum_apriori),
          .o_overflow(enum_overflow)
      );
    end else begin : g_inner
      hsd_enum #(
          .LEVEL   (level),
          .N_STREAM(N_STREAM),
          .K_BEST  (K_BEST),
          .PAM_MAX (PAM_MAX)
      ) u_enum (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_freeze  (freeze),
          .i_valid   (g_level[level-1].valid),
          .i_parents (g_level[level-1].survivors),
          .i_row     (row),
          .i_overflow(g_level[level-1].overflow),
          .o_valid   (enum_valid),
          .o_lists   (enum_lists),
          .o_paths   (enum_paths),
          .o_r2x8    (enum_r2x8),
          .o_apriori (enum_apriori),
          .o_overflow(enum_overflow)
      );
    end

    hsd_kbest #(
        .LEVEL (level),
        .K_BEST(K_BEST)
    ) u_kbest (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_freeze   (freeze),
        .i_valid    (enum_valid),
        .i_lists    (enum_lists),
        .i_paths    (enum_paths),
        .i_r2x8     (enum_r2x8),
        .i_apriori  (enum_apriori),
        .i_overflow (enum_overflow),
        .o_valid    (valid),
        .o_survivors(survivors),
        .o_overflow (overflow)
    );
  end

  // Sideband, one segment per level under that level's freeze copy. The a priori product is the same in
  // every row, so the line also carries row 0's copy and level l takes it after l segments.
  typedef struct packed {
    logic [AP_PRODUCT_W-1:0] product;
    logic [SIDE_W-1:0]       side;
  } carried_t;

  for (genvar level = 0; level < LEVELS; level++) begin : g_side
    carried_t side_in;
    carried_t side_r  [LEVEL_DEPTH];

    if (level == 0) begin : g_first
      assign side_in = '{product: i_rows[0].ap_product, side: i_side};
    end else begin : g_next
      assign side_in = g_side[level-1].side_r[LEVEL_DEPTH-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_freeze[level]) begin
        side_r[0] <= side_in;
        for (int stage = 1; stage < LEVEL_DEPTH; stage++) side_r[stage] <= side_r[stage-1];
      end
    end
  end

  // flags are qualified here so that an empty slot never shows an unknown flag
  always_comb begin
    o_survivors = g_level[LEVELS-1].survivors;
    for (int rank = 0; rank < K_BEST; rank++) begin
      o_survivors[rank].valid = g_level[LEVELS-1].survivors[rank].valid && g_level[LEVELS-1].valid;
    end
  end

  assign o_valid = g_level[LEVELS-1].valid;
  assign o_side = g_side[LEVELS-1].side_r[LEVEL_DEPTH-1].side;
  assign o_overflow = g_level[LEVELS-1].overflow && g_level[LEVELS-1].valid;

`ifndef SYNTHESIS
  logic plain;
  logic survivors_sorted;

  // a tone without a priori information, which alone gives sorted survivors
  always_comb begin
    plain = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        if (k < int'(i_rows[level].cfg.bits) && i_rows[level].ap_llr[k] != '0 && i_rows[0].ap_product != '0)
          plain = 1'b0;
      end
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_plain
    logic plain_in;
    logic [LEVEL_DEPTH-1:0] plain_r;

    if (level == 0) begin : g_first
      assign plain_in = plain;
    end else begin : g_next
      assign plain_in = g_plain[level-1].plain_r[LEVEL_DEPTH-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_freeze[level]) plain_r <= {plain_r[LEVEL_DEPTH-2:0], plain_in};
    end
  end

  always_comb begin
    survivors_sorted = 1'b1;
    for (int rank = 1; rank < K_BEST; rank++) begin
      if (o_survivors[rank].valid && !o_survivors[rank-1].valid) survivors_sorted = 1'b0;
      if (g_plain[LEVELS-1].plain_r[LEVEL_DEPTH-1] && o_survivors[rank].valid &&
          o_survivors[rank].pd < o_survivors[rank-1].pd)
        survivors_sorted = 1'b0;
    end
  end

  // the freeze copies always agree
  assert property (@(posedge i_clk) !i_rst_n || i_freeze == '0 || i_freeze == '1);

  // every tone keeps at least one candidate, valid ones first, sorted without a priori information
`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_survivors[0].valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> survivors_sorted);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || o_survivors[0].valid);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || survivors_sorted);
`endif

endmodule
