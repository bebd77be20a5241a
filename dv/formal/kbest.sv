module formal_kbest
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    parameter int LEVEL   = 1,
    // verilator lint_off VARHIDDEN
    parameter int K_BEST  = 4,
    parameter int SMALL_W = 3
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_overflow
);

  // the merge keeps nothing from one tone to the next, so one tone held at the input stands for all
  logic                     i_freeze;
  logic                     i_valid;
  child_list_t [K_BEST-1:0] i_lists;
  logic        [  PD_W-1:0] i_r2x8;

  assign i_freeze = 1'b0;
  assign i_valid  = 1'b1;

  always_ff @(posedge i_clk) begin
    i_lists <= i_lists;
    i_r2x8  <= i_r2x8;
  end

  logic                   o_valid;
  survivor_t [K_BEST-1:0] o_survivors;
  logic                   o_overflow;
  path_t     [K_BEST-1:0] paths;
  logic                   started = 1'b0;
  logic                   lists_sorted;
  logic      [       7:0] track_r;

  // each parent's path names its list, so a survivor shows where it came from
  always_comb begin
    for (int list = 0; list < K_BEST; list++) begin
      paths[list] = '0;
      for (int level = 0; level < LEVEL; level++) paths[list][level] = SYM_W'(list + level);
    end
  end

  hsd_kbest #(
      .LEVEL (LEVEL),
      .K_BEST(K_BEST)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_freeze   (i_freeze),
      .i_valid    (i_valid),
      .i_lists    (i_lists),
      .i_paths    (paths),
      .i_r2x8     (i_r2x8),
      .i_overflow (i_overflow),
      .o_valid    (o_valid),
      .o_survivors(o_survivors),
      .o_overflow (o_overflow)
  );

  hsd_kbest_check #(
      .LEVEL (LEVEL),
      .K_BEST(K_BEST)
  ) check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_freeze   (i_freeze),
      .i_valid    (i_valid),
      .i_lists    (i_lists),
      .i_paths    (paths),
      .i_r2x8     (i_r2x8),
      .o_valid    (o_valid),
      .o_survivors(o_survivors),
      .i_track    (track_r)
  );

  // a sorted child list starts at or below the front of each ray
  always_comb begin
    lists_sorted = 1'b1;
    for (int list = 0; list < K_BEST; list++) begin
      if (i_lists[list].toward.count != '0 && i_lists[list].toward.distance < i_lists[list].distance)
        lists_sorted = 1'b0;
      if (i_lists[list].away.count != '0 && i_lists[list].away.distance < i_lists[list].distance) lists_sorted = 1'b0;
    end
  end

  // distances, increments and 8R^2 stay below 2^SMALL_W or sit at the saturation value
  function automatic logic narrow(input logic [PD_W-1:0] value);
    return value < PD_W'(1 << SMALL_W) || value == PD_SAT;
  endfunction

  logic values_narrow;

  always_comb begin
    values_narrow = narrow(i_r2x8);
    for (int list = 0; list < K_BEST; list++) begin
      values_narrow &= narrow(i_lists[list].distance) && narrow(i_lists[list].toward.distance) &&
          narrow(i_lists[list].toward.delta) && narrow(i_lists[list].away.distance) && narrow(i_lists[list].away.delta);
    end
  end

  // the tracked child has no reset and never changes, so the proof covers every choice
  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    track_r <= track_r;
  end

  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_valid || lists_sorted);
    assume (values_narrow);
    assume (track_r < 8'(K_BEST * (2 * K_BEST - 1)));
  end

endmodule
