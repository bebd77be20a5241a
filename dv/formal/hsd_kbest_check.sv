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
    output logic                        o_sorted
);

  // a list can give at most K_BEST children to the result, so later ones are left out
  localparam int SLOTS = K_BEST;
  localparam int CHILDREN = K_BEST * SLOTS;
  localparam int LIST_W = $clog2(K_BEST);
  localparam int KEY_W = 1 + PM_W + LIST_W;
  localparam int TAKEN_W = $clog2(SLOTS + 1);

  // list order: the least open front, ties to the nearest symbol, then toward, then away
  // verilator lint_off UNUSEDSIGNAL
  function automatic pick_e least_front(input child_t nearest, input ray_t toward, input ray_t away);
    pick_e best;
    logic [PM_W-1:0] best_metric;
    best = PICK_NONE;
    best_metric = '0;
    if (nearest.valid) begin
      best = PICK_NEAR;
      best_metric = nearest.metric;
    end
    if (toward.count != '0 && (best == PICK_NONE || toward.metric < best_metric)) begin
      best = PICK_TOWARD;
      best_metric = toward.metric;
    end
    if (away.count != '0 && (best == PICK_NONE || away.metric < best_metric)) best = PICK_AWAY;
    return best;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // the first K_BEST children of every list in list order, each ray stepped by the package's ray step
  child_t [CHILDREN-1:0] children;
  logic                  lists_sorted;

  always_comb begin
    lists_sorted = 1'b1;
    for (int list = 0; list < K_BEST; list++) begin
      child_t nearest;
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
        away.count   = '0;
      end
      children[base] = i_lists[list].head;
      children[base].valid = i_lists[list].valid;
      children[base+1] = i_lists[list].next;
      children[base+1].valid = i_lists[list].valid && i_lists[list].next.valid;
      for (int position = 2; position < SLOTS; position++) begin
        front = least_front(nearest, toward, away);
        case (front)
          PICK_NEAR: begin
            children[base+position] = nearest;
            nearest.valid = 1'b0;
          end
          PICK_TOWARD: begin
            children[base+position] = '{valid: 1'b1, metric: toward.metric, symbol: toward.symbol};
            toward = ray_step(toward, i_lists[list].up, i_r2x8, i_apriori);
          end
          PICK_AWAY: begin
            children[base+position] = '{valid: 1'b1, metric: away.metric, symbol: away.symbol};
            away = ray_step(away, !i_lists[list].up, i_r2x8, i_apriori);
          end
          default: children[base+position] = '0;
        endcase
      end
      for (int position = 1; position < SLOTS; position++) begin
        if (children[base+position].valid &&
            (!children[base+position-1].valid || children[base+position].metric < children[base+position-1].metric))
          lists_sorted = 1'b0;
      end
    end
  end

  assign o_sorted = lists_sorted;

  // a survivor names its list by its parent's path, which must be unique among the valid parents
  logic lists_named;
  logic lists_distinct;

  function automatic logic same_parent(input path_t first, input path_t second);
    logic same;
    same = 1'b1;
    for (int level = 0; level < LEVEL; level++) if (first[level] != second[level]) same = 1'b0;
    return same;
  endfunction

  always_comb begin
    lists_named = 1'b1;
    lists_distinct = 1'b1;
    for (int list = 0; list < K_BEST; list++) begin
      for (int other = list + 1; other < K_BEST; other++) begin
        if (i_lists[list].valid && i_lists[other].valid && same_parent(i_paths[list], i_paths[other]))
          lists_named = 1'b0;
      end
      for (int position = 0; position < SLOTS; position++) begin
        for (int earlier = 0; earlier < position; earlier++) begin
          if (children[list*SLOTS+position].valid &&
              children[list*SLOTS+position].symbol == children[list*SLOTS+earlier].symbol)
            lists_distinct = 1'b0;
        end
      end
    end
  end

  // the tone leaves KBEST_DEPTH unfrozen cycles later, its lists travel with it
  typedef struct packed {
    logic                  sorted;
    logic                  named;
    logic                  distinct;
    logic [K_BEST-1:0]     list_valid;
    path_t [K_BEST-1:0]    paths;
    child_t [CHILDREN-1:0] children;
  } tone_t;

  tone_t                   tone_nxt;
  logic  [KBEST_DEPTH-1:0] line_valid_r;
  tone_t                   line_r       [KBEST_DEPTH];
  tone_t                   out_tone;

  always_comb begin
    tone_nxt.sorted = lists_sorted;
    tone_nxt.named = lists_named;
    tone_nxt.distinct = lists_distinct;
    for (int list = 0; list < K_BEST; list++) tone_nxt.list_valid[list] = i_lists[list].valid;
    tone_nxt.paths = i_paths;
    tone_nxt.children = children;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) line_valid_r <= '0;
    else if (!i_freeze) line_valid_r <= {line_valid_r[KBEST_DEPTH-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      line_r[0] <= tone_nxt;
      for (int stage = 1; stage < KBEST_DEPTH; stage++) line_r[stage] <= line_r[stage-1];
    end
  end

  assign out_tone = line_r[KBEST_DEPTH-1];

  // the list each survivor names
  logic [LIST_W-1:0] source       [K_BEST];
  logic [K_BEST-1:0] source_found;

  always_comb begin
    for (int rank = 0; rank < K_BEST; rank++) begin
      source[rank] = '0;
      source_found[rank] = 1'b0;
      for (int list = 0; list < K_BEST; list++) begin
        if (out_tone.list_valid[list] && !source_found[rank] && same_parent(
                o_survivors[rank].path, out_tone.paths[list]
            )) begin
          source[rank] = LIST_W'(list);
          source_found[rank] = 1'b1;
        end
      end
    end
  end

  // Survivor r must be the head of the list it names, after the survivors before it took theirs, and no head of
  // any list may sort ahead of it. After the last step the heads left behind are what the merge did not take.
  child_t [K_BEST-1:0] heads    [K_BEST+1];
  logic   [ KEY_W-1:0] head_keys[K_BEST+1] [K_BEST];

  always_comb begin
    for (int rank = 0; rank <= K_BEST; rank++) begin
      for (int list = 0; list < K_BEST; list++) begin
        logic [TAKEN_W-1:0] taken;
        taken = '0;
        for (int earlier = 0; earlier < rank; earlier++) begin
          if (o_survivors[earlier].valid && source[earlier] == LIST_W'(list)) taken += 1'b1;
        end
        heads[rank][list] = '0;
        for (int position = 0; position < SLOTS; position++) begin
          if (taken == TAKEN_W'(position)) heads[rank][list] = out_tone.children[list*SLOTS+position];
        end
        head_keys[rank][list] = {
          !heads[rank][list].valid, heads[rank][list].valid ? heads[rank][list].metric : PM_W'(0), LIST_W'(list)
        };
      end
    end
  end

  logic [KEY_W-1:0] survivor_keys      [K_BEST];
  logic             heads_least;
  logic             lists_in_order;
  logic             survivors_distinct;
  logic             survivors_least;

  always_comb begin
    heads_least = 1'b1;
    lists_in_order = 1'b1;
    for (int rank = 0; rank < K_BEST; rank++) begin
      survivor_t wanted;
      survivor_keys[rank] = {
        !o_survivors[rank].valid,
        o_survivors[rank].valid ? o_survivors[rank].pd : PM_W'(0),
        o_survivors[rank].valid ? source[rank] : LIST_W'(0)
      };
      for (int list = 0; list < K_BEST; list++) begin
        if (head_keys[rank][list] < survivor_keys[rank]) heads_least = 1'b0;
      end

      wanted.valid = heads[rank][source[rank]].valid;
      wanted.pd = heads[rank][source[rank]].metric;
      wanted.path = '0;
      for (int level = 0; level < LEVEL; level++) wanted.path[level] = out_tone.paths[source[rank]][level];
      wanted.path[LEVEL] = heads[rank][source[rank]].symbol;
      if (o_survivors[rank].valid && (!source_found[rank] || o_survivors[rank] != wanted)) lists_in_order = 1'b0;
    end
  end

  always_comb begin
    survivors_distinct = 1'b1;
    for (int rank = 0; rank < K_BEST; rank++) begin
      for (int earlier = 0; earlier < rank; earlier++) begin
        if (o_survivors[rank].valid && o_survivors[earlier].valid && o_survivors[rank].path == o_survivors[earlier].path)
          survivors_distinct = 1'b0;
      end
    end
  end

  // with sorted lists: survivors ascend, and every child left behind sorts after the last of them
  always_comb begin
    logic [KEY_W-1:0] last_key;
    survivors_least = 1'b1;
    last_key = '0;
    for (int rank = 0; rank < K_BEST; rank++) begin
      if (rank > 0 && survivor_keys[rank] < survivor_keys[rank-1]) survivors_least = 1'b0;
      if (o_survivors[rank].valid) last_key = survivor_keys[rank];
    end
    for (int list = 0; list < K_BEST; list++) begin
      if (heads[K_BEST][list].valid && (head_keys[K_BEST][list] < last_key || !o_survivors[K_BEST-1].valid))
        survivors_least = 1'b0;
    end
  end

`ifndef FORMAL
  a_kbest_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == line_valid_r[KBEST_DEPTH-1]);
  a_kbest_head_least :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && out_tone.named |-> heads_least);
  a_kbest_list_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && out_tone.named |-> lists_in_order);
  a_kbest_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && out_tone.named && out_tone.distinct |-> survivors_distinct);
  a_kbest_least :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && out_tone.named && out_tone.sorted |-> survivors_least);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || o_valid == line_valid_r[KBEST_DEPTH-1]);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || !out_tone.named || heads_least);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || !out_tone.named || lists_in_order);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || !out_tone.named || !out_tone.distinct || survivors_distinct);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || !out_tone.named || !out_tone.sorted || survivors_least);

endmodule
