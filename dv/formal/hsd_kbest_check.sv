module hsd_kbest_check
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    parameter int LEVEL  = 0,
    // verilator lint_off VARHIDDEN
    parameter int K_BEST = hsd_pkg::K_BEST
    // verilator lint_on VARHIDDEN
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_freeze,
    input  logic                        i_valid,
    input  child_list_t    [K_BEST-1:0] i_lists,
    input  path_t          [K_BEST-1:0] i_paths,
    input  logic           [  PD_W-1:0] i_r2x8,
    input  level_apriori_t              i_apriori,
    input  logic                        o_valid,
    input  survivor_t      [K_BEST-1:0] o_survivors,
    input  logic           [       7:0] i_track,
    output logic                        o_sorted
);

  // a list can give at most K_BEST children to the result, so later ones are left out
  localparam int SLOTS = K_BEST;
  localparam int CHILDREN = K_BEST * SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LIST_W = $clog2(K_BEST);
  localparam int KEY_W = 1 + PM_W + LIST_W + SLOT_W;

  typedef struct packed {
    logic                    valid;
    logic [PM_W-1:0]         metric;
    logic signed [SYM_W-1:0] symbol;
    logic [LIST_W-1:0]       list;
  } child_t;

  // the first K_BEST children of every list in list order, by the package's front choice and ray step
  child_t             children[CHILDREN];
  logic   [KEY_W-1:0] keys    [CHILDREN];
  logic               lists_sorted;

  always_comb begin
    lists_sorted = 1'b1;
    for (int list = 0; list < K_BEST; list++) begin
      hsd_pkg::child_t nearest;
      ray_t toward;
      ray_t away;
      pick_e front;
      int base;

      base = list * SLOTS;
      nearest = i_lists[list].nearest;
      nearest.valid = i_lists[list].valid && i_lists[list].next.valid && nearest.valid;
      toward = i_lists[list].toward;
      away = i_lists[list].away;
      if (!i_lists[list].valid || !i_lists[list].next.valid) begin
        toward.count = '0;
        away.count = '0;
      end
      children[base] = '{
          valid: i_lists[list].valid,
          metric: i_lists[list].head.metric,
          symbol: i_lists[list].head.symbol,
          list: LIST_W'(list)
      };
      children[base+1] = '{
          valid: i_lists[list].valid && i_lists[list].next.valid,
          metric: i_lists[list].next.metric,
          symbol: i_lists[list].next.symbol,
          list: LIST_W'(list)
      };
      for (int position = 2; position < SLOTS; position++) begin
        front = front_pick(nearest, toward, away);
        children[base+position].valid = front != PICK_NONE;
        children[base+position].list = LIST_W'(list);
        case (front)
          PICK_NEAR: begin
            children[base+position].metric = nearest.metric;
            children[base+position].symbol = nearest.symbol;
            nearest.valid = 1'b0;
          end
          PICK_TOWARD: begin
            children[base+position].metric = toward.metric;
            children[base+position].symbol = toward.symbol;
            toward = ray_step(toward, i_lists[list].up, i_r2x8, i_apriori);
          end
          PICK_AWAY: begin
            children[base+position].metric = away.metric;
            children[base+position].symbol = away.symbol;
            away = ray_step(away, !i_lists[list].up, i_r2x8, i_apriori);
          end
          default: begin
            children[base+position].metric = '0;
            children[base+position].symbol = '0;
          end
        endcase
      end
      for (int position = 1; position < SLOTS; position++) begin
        if (children[base+position].valid &&
            (!children[base+position-1].valid || children[base+position].metric < children[base+position-1].metric))
          lists_sorted = 1'b0;
      end
    end

    for (int child = 0; child < CHILDREN; child++) begin
      keys[child] = {
        !children[child].valid,
        children[child].valid ? children[child].metric : PM_W'(0),
        LIST_W'(child / SLOTS),
        SLOT_W'(child % SLOTS)
      };
    end
  end

  assign o_sorted = lists_sorted;

  // rank of a child: the number of valid children ahead of it
  localparam int RANK_W = $clog2(CHILDREN + 1);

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
    survivor.pd = children[child].metric;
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
  logic      [KBEST_DEPTH-1:0] line_sorted_r;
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
      line_sorted_r <= {line_sorted_r[KBEST_DEPTH-2:0], lists_sorted};
      for (int stage = 1; stage < KBEST_DEPTH; stage++) begin
        line_r[stage] <= line_r[stage-1];
        line_known_r[stage] <= line_known_r[stage-1];
      end
    end
  end

  // the k least children, in order, whenever every list is sorted
  logic survivors_match;

  always_comb begin
    survivors_match = 1'b1;
    for (int rank = 0; rank < K_BEST; rank++) begin
      if (o_survivors[rank].valid != line_r[KBEST_DEPTH-1][rank].valid) survivors_match = 1'b0;
      if (line_known_r[KBEST_DEPTH-1][rank] && (o_survivors[rank].pd != line_r[KBEST_DEPTH-1][rank].pd ||
                                                o_survivors[rank].path != line_r[KBEST_DEPTH-1][rank].path))
        survivors_match = 1'b0;
    end
    if (!line_sorted_r[KBEST_DEPTH-1]) survivors_match = 1'b1;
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
