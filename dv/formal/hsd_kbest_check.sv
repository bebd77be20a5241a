module hsd_kbest_check
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    parameter int LEVEL  = 0,
    // verilator lint_off VARHIDDEN
    parameter int K_BEST = hsd_pkg::K_BEST
    // verilator lint_on VARHIDDEN
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_freeze,
    input logic                     i_valid,
    input child_list_t [K_BEST-1:0] i_lists,
    input path_t       [K_BEST-1:0] i_paths,
    input logic        [  PD_W-1:0] i_r2x8,
    input logic                     o_valid,
    input survivor_t   [K_BEST-1:0] o_survivors,
    input logic        [       7:0] i_track
);

  // a list can give at most K_BEST children to the result, so later ones are left out
  localparam int STEPS = K_BEST - 1;
  localparam int SLOTS = 1 + 2 * STEPS;
  localparam int CHILDREN = K_BEST * SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LIST_W = $clog2(K_BEST);
  localparam int KEY_W = 1 + PD_W + LIST_W + SLOT_W;

  typedef struct packed {
    logic                    valid;
    logic [PD_W-1:0]         distance;
    logic signed [SYM_W-1:0] symbol;
    logic [LIST_W-1:0]       list;
  } child_t;

  function automatic logic [PD_W-1:0] add_usat(input logic [PD_W-1:0] a, input logic [PD_W-1:0] b);
    logic [PD_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[PD_W] ? PD_SAT : sum[PD_W-1:0];
  endfunction

  // every child of every list, head first, then each ray in step order
  child_t             children[CHILDREN];
  logic   [KEY_W-1:0] keys    [CHILDREN];

  always_comb begin
    for (int list = 0; list < K_BEST; list++) begin
      logic [PD_W-1:0] toward_distance;
      logic [PD_W-1:0] toward_delta;
      logic [PD_W-1:0] away_distance;
      logic [PD_W-1:0] away_delta;
      logic signed [SYM_W-1:0] step;
      int base;

      base = list * SLOTS;
      step = i_lists[list].up ? SYM_W'(2) : -SYM_W'(2);
      children[base] = '{
          valid: i_lists[list].valid,
          distance: i_lists[list].distance,
          symbol: i_lists[list].symbol,
          list: LIST_W'(list)
      };

      toward_distance = i_lists[list].toward.distance;
      toward_delta = i_lists[list].toward.delta;
      away_distance = i_lists[list].away.distance;
      away_delta = i_lists[list].away.delta;
      for (int index = 0; index < STEPS; index++) begin
        children[base+1+index] = '{
            valid: i_lists[list].valid && i_lists[list].toward.count > KIDX_W'(index),
            distance: toward_distance,
            symbol: i_lists[list].toward.symbol + SYM_W'(index) * step,
            list: LIST_W'(list)
        };
        children[base+1+STEPS+index] = '{
            valid: i_lists[list].valid && i_lists[list].away.count > KIDX_W'(index),
            distance: away_distance,
            symbol: i_lists[list].away.symbol - SYM_W'(index) * step,
            list: LIST_W'(list)
        };
        toward_distance = add_usat(toward_distance, toward_delta);
        toward_delta = add_usat(toward_delta, i_r2x8);
        away_distance = add_usat(away_distance, away_delta);
        away_delta = add_usat(away_delta, i_r2x8);
      end
    end

    for (int child = 0; child < CHILDREN; child++) begin
      keys[child] = {
        !children[child].valid,
        children[child].valid ? children[child].distance : PD_W'(0),
        LIST_W'(child / SLOTS),
        SLOT_W'(child % SLOTS)
      };
    end
  end

  // rank of a child: the number of valid children ahead of it
  localparam int RANK_W = $clog2(CHILDREN + 1);
  localparam int CHILD_W = $clog2(CHILDREN);

  function automatic logic [RANK_W-1:0] rank_of(input int child);
    logic [RANK_W-1:0] rank;
    rank = '0;
    for (int other = 0; other < CHILDREN; other++) begin
      if (children[other].valid && keys[other] < keys[child]) rank += 1'b1;
    end
    return rank;
  endfunction

  function automatic survivor_t survivor_of(input int child);
    survivor_t survivor;
    survivor.valid = 1'b1;
    survivor.pd = children[child].distance;
    survivor.path = '0;
    for (int level = 0; level < LEVEL; level++) survivor.path[level] = i_paths[children[child].list][level];
    survivor.path[LEVEL] = children[child].symbol;
    return survivor;
  endfunction

  // a proof tracks one child chosen freely, a simulation every child
  logic [RANK_W-1:0] valid_count;
  survivor_t [K_BEST-1:0] expected;
  logic [K_BEST-1:0] expected_known;

  always_comb begin
    valid_count = '0;
    for (int child = 0; child < CHILDREN; child++) valid_count += RANK_W'(children[child].valid);
    expected = '0;
    expected_known = '0;
    for (int rank = 0; rank < K_BEST; rank++) expected[rank].valid = RANK_W'(rank) < valid_count;
`ifdef FORMAL
    if (children[i_track].valid && rank_of(int'(i_track)) < RANK_W'(K_BEST)) begin
      expected[rank_of(int'(i_track))] = survivor_of(int'(i_track));
      expected_known[rank_of(int'(i_track))] = 1'b1;
    end
`else
    if (i_valid) begin
      for (int child = 0; child < CHILDREN; child++) begin
        if (children[child].valid && rank_of(child) < RANK_W'(K_BEST)) begin
          expected[rank_of(child)] = survivor_of(child);
          expected_known[rank_of(child)] = 1'b1;
        end
      end
    end
`endif
  end

  // the tone leaves KBEST_DEPTH unfrozen cycles later
  logic      [KBEST_DEPTH-1:0] line_valid_r;
  survivor_t [     K_BEST-1:0] line_r       [KBEST_DEPTH];
  logic      [     K_BEST-1:0] line_known_r [KBEST_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) line_valid_r <= '0;
    else if (!i_freeze) line_valid_r <= {line_valid_r[KBEST_DEPTH-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      line_r[0] <= expected;
      line_known_r[0] <= expected_known;
      for (int stage = 1; stage < KBEST_DEPTH; stage++) begin
        line_r[stage] <= line_r[stage-1];
        line_known_r[stage] <= line_known_r[stage-1];
      end
    end
  end

  logic survivors_match;

  always_comb begin
    survivors_match = 1'b1;
    for (int rank = 0; rank < K_BEST; rank++) begin
      if (o_survivors[rank].valid != line_r[KBEST_DEPTH-1][rank].valid) survivors_match = 1'b0;
      if (line_known_r[KBEST_DEPTH-1][rank] && (o_survivors[rank].pd != line_r[KBEST_DEPTH-1][rank].pd ||
                                                o_survivors[rank].path != line_r[KBEST_DEPTH-1][rank].path))
        survivors_match = 1'b0;
    end
  end

`ifndef FORMAL
  a_kbest_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == line_valid_r[KBEST_DEPTH-1]);
  a_kbest_least :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> survivors_match);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || o_valid == line_valid_r[KBEST_DEPTH-1]);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || survivors_match);

endmodule
