module formal_kbest
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    parameter int LEVEL = 1,
    // verilator lint_off VARHIDDEN
    parameter int K_BEST = 4,
    parameter int SMALL_W = 3,
    parameter int BITS_MAX = 2
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_overflow
);

  // the merge keeps nothing from one tone to the next, so one tone held at the input stands for all
  logic                        i_freeze;
  logic                        i_valid;
  child_list_t    [K_BEST-1:0] i_lists;
  logic           [  PD_W-1:0] i_r2x8;
  level_apriori_t              i_apriori;

  assign i_freeze = 1'b0;
  assign i_valid  = 1'b1;

  always_ff @(posedge i_clk) begin
    i_lists   <= i_lists;
    i_r2x8    <= i_r2x8;
    i_apriori <= i_apriori;
  end

  logic                   o_valid;
  survivor_t [K_BEST-1:0] o_survivors;
  logic                   o_overflow;
  path_t     [K_BEST-1:0] paths;
  logic                   started = 1'b0;
  logic                   lists_sorted;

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
      .i_apriori  (i_apriori),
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
      .i_apriori  (i_apriori),
      .o_valid    (o_valid),
      .o_survivors(o_survivors),
      .o_sorted   (lists_sorted)
  );

  // metrics, increments, weights and 8R^2 stay below 2^SMALL_W or sit at the saturation value
  function automatic logic narrow(input logic [PM_W-1:0] value, input logic [PM_W-1:0] saturated);
    return value < PM_W'(1 << SMALL_W) || value == saturated;
  endfunction

  function automatic logic narrow_list(input child_list_t list);
    return narrow(list.head.metric, PM_SAT) && narrow(list.next.metric, PM_SAT) && narrow(list.nearest.metric, PM_SAT)
        && narrow(list.toward.metric, PM_SAT) && narrow(PM_W'(list.toward.delta), PM_W'(PD_SAT)) &&
        narrow(list.away.metric, PM_SAT) && narrow(PM_W'(list.away.delta), PM_W'(PD_SAT));
  endfunction

  logic values_narrow;

  always_comb begin
    values_narrow = narrow(PM_W'(i_r2x8), PM_W'(PD_SAT)) && i_apriori.bits <= 3'(BITS_MAX);
    for (int k = 0; k < BITS_AXIS_MAX; k++) values_narrow &= i_apriori.weight[k] < WEIGHT_W'(1 << SMALL_W);
    for (int list = 0; list < K_BEST; list++) values_narrow &= narrow_list(i_lists[list]);
  end

  // every symbol a ray can still emit is a symbol of the level
  function automatic logic ray_inside(input ray_t ray, input logic increasing, input logic [2:0] bits);
    logic signed [SYM_W-1:0] last;
    last = increasing ? ray.symbol + SYM_W'(2 * (int'(ray.count) - 1)) : ray.symbol - SYM_W'(2 * (int'(ray.count) - 1));
    return ray.count == '0 || (symbol_inside(ray.symbol, bits) && symbol_inside(last, bits));
  endfunction

  logic lists_inside;

  always_comb begin
    lists_inside = 1'b1;
    for (int list = 0; list < K_BEST; list++) begin
      if (!ray_inside(i_lists[list].toward, i_lists[list].up, i_apriori.bits)) lists_inside = 1'b0;
      if (!ray_inside(i_lists[list].away, !i_lists[list].up, i_apriori.bits)) lists_inside = 1'b0;
    end
  end

  always_ff @(posedge i_clk) started <= 1'b1;

  // lists are arbitrary, except that a level without a priori weight gets sorted ones, as the enumerator proof shows
  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!i_valid || !apriori_plain(i_apriori) || lists_sorted);
    assume (values_narrow);
    assume (lists_inside);
  end

endmodule
