module hsd_kbest
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    parameter int LEVEL  = 0,
    // verilator lint_off VARHIDDEN
    // reduced builds override the package sizes here
    parameter int K_BEST = hsd_pkg::K_BEST
    // verilator lint_on VARHIDDEN
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_freeze,
    input  logic                        i_valid,
    input  child_list_t    [K_BEST-1:0] i_lists,
    // only the levels above this one are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  path_t          [K_BEST-1:0] i_paths,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  PD_W-1:0] i_r2x8,
    input  level_apriori_t              i_apriori,
    input  logic                        i_overflow,
    output logic                        o_valid,
    output survivor_t      [K_BEST-1:0] o_survivors,
    output logic                        o_overflow
);

  // stage numbers, counted in registers from the input
  localparam int ST_PREP = 1;
  localparam int ST_RANK = ST_PREP + 1;
  localparam int ST_ORDER = ST_RANK + 1;
  localparam int ST_STEP = ST_ORDER + 1;
  localparam int ST_GATHER = ST_STEP + K_BEST - 1;
  localparam int PAD = KBEST_DEPTH - ST_GATHER;
  localparam int PAIRS = K_BEST * (K_BEST - 1) / 2;
  localparam int RANK_W = $clog2(K_BEST);

  if (K_BEST < 2 || K_BEST > hsd_pkg::K_BEST) begin : g_bad_k
    $error("hsd_kbest: K_BEST must lie in 2 .. hsd_pkg::K_BEST");
  end
  if (PAD < 0) begin : g_bad_depth
    $error("hsd_kbest: merge does not fit KBEST_DEPTH");
  end
  if (LEVEL < 0 || LEVEL >= N_LEVEL) begin : g_bad_level
    $error("hsd_kbest: LEVEL out of range");
  end

  function automatic int pair_index(input int low, input int high);
    return low * K_BEST - (low * (low + 1)) / 2 + (high - low - 1);
  endfunction

  // tone valid and sidebands, 8R^2 and the a priori setup up to the last step
  logic           [KBEST_DEPTH-1:0] valid_r;
  logic           [KBEST_DEPTH-1:0] overflow_r;
  logic           [       PD_W-1:0] r2x8_r     [ST_GATHER-2];
  level_apriori_t                   apriori_r  [ST_GATHER-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else if (!i_freeze) valid_r <= {valid_r[KBEST_DEPTH-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      overflow_r <= {overflow_r[KBEST_DEPTH-2:0], i_overflow};
      r2x8_r[0] <= i_r2x8;
      apriori_r[0] <= i_apriori;
      for (int stage = 1; stage < ST_GATHER - 2; stage++) begin
        r2x8_r[stage] <= r2x8_r[stage-1];
        apriori_r[stage] <= apriori_r[stage-1];
      end
    end
  end

  // parent paths up to the gather, only the levels above this one
  path_t [K_BEST-1:0] gather_paths;

  if (LEVEL == 0) begin : g_root
    assign gather_paths = '0;
  end else begin : g_paths
    logic [K_BEST-1:0][LEVEL-1:0][SYM_W-1:0] paths_r[ST_GATHER-1];

    always_ff @(posedge i_clk) begin
      if (!i_freeze) begin
        for (int list = 0; list < K_BEST; list++) paths_r[0][list] <= i_paths[list][LEVEL-1:0];
        for (int stage = 1; stage < ST_GATHER - 1; stage++) paths_r[stage] <= paths_r[stage-1];
      end
    end

    always_comb begin
      gather_paths = '0;
      for (int list = 0; list < K_BEST; list++) gather_paths[list][LEVEL-1:0] = paths_r[ST_GATHER-2][list];
    end
  end

  // entry: merge form of every list, pairwise order of heads
  list_state_t             prep_nxt [K_BEST];
  list_state_t             prep_r   [K_BEST];
  logic        [PAIRS-1:0] less_nxt;
  logic        [PAIRS-1:0] less_r;

  always_comb begin
    for (int list = 0; list < K_BEST; list++) begin
      prep_nxt[list] = list_entry(i_lists[list], KIDX_W'(list), i_r2x8, i_apriori);
    end
  end

  always_comb begin
    for (int low = 0; low < K_BEST; low++) begin
      for (int high = low + 1; high < K_BEST; high++) begin
        less_nxt[pair_index(low, high)] = order_key(i_lists[low].valid, i_lists[low].head.metric, KIDX_W'(low)) <
            order_key(i_lists[high].valid, i_lists[high].head.metric, KIDX_W'(high));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      prep_r <= prep_nxt;
      less_r <= less_nxt;
    end
  end

  // rank of each head among all heads, and which heads sort ahead of the leader's next child
  logic        [RANK_W-1:0] rank_nxt        [K_BEST];
  logic        [RANK_W-1:0] rank_r          [K_BEST];
  logic        [K_BEST-1:0] leads;
  key_t                     lead_next_key;
  logic        [K_BEST-1:0] before_lead_nxt;
  logic        [K_BEST-1:0] before_lead_r;
  list_state_t              rank_entries_r  [K_BEST];

  always_comb begin
    for (int list = 0; list < K_BEST; list++) begin
      rank_nxt[list] = '0;
      leads[list] = 1'b1;
      for (int other = 0; other < K_BEST; other++) begin
        if (other < list) begin
          rank_nxt[list] += RANK_W'(less_r[pair_index(other, list)]);
          if (less_r[pair_index(other, list)]) leads[list] = 1'b0;
        end else if (other > list) begin
          rank_nxt[list] += RANK_W'(!less_r[pair_index(list, other)]);
          if (!less_r[pair_index(list, other)]) leads[list] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    lead_next_key = '0;
    for (int list = 0; list < K_BEST; list++) begin
      if (leads[list]) lead_next_key |= order_key(prep_r[list].next.valid, prep_r[list].next.metric, KIDX_W'(list));
    end
    for (int list = 0; list < K_BEST; list++) begin
      before_lead_nxt[list] = order_key(prep_r[list].head.valid, prep_r[list].head.metric, KIDX_W'(list)) <
          lead_next_key;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      rank_r <= rank_nxt;
      before_lead_r <= before_lead_nxt;
      rank_entries_r <= prep_r;
    end
  end

  // lists in head order
  list_state_t              order_nxt       [K_BEST];
  list_state_t              order_r         [K_BEST];
  logic        [K_BEST-1:0] order_ahead_nxt;
  logic        [K_BEST-1:0] order_ahead_r;

  always_comb begin
    for (int slot = 0; slot < K_BEST; slot++) begin
      order_nxt[slot] = '0;
      order_ahead_nxt[slot] = slot == 0;
      for (int list = 0; list < K_BEST; list++) begin
        if (rank_r[list] == RANK_W'(slot)) begin
          order_nxt[slot] |= rank_entries_r[list];
          if (slot != 0) order_ahead_nxt[slot] |= before_lead_r[list];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      order_r <= order_nxt;
      order_ahead_r <= order_ahead_nxt;
    end
  end

  // one survivor per step
  for (genvar step = 0; step < K_BEST - 1; step++) begin : g_step
    localparam int SLOTS = K_BEST - step;
    localparam int TAP = ST_STEP + step - 1;

    list_state_t             entries_in[  SLOTS];
    logic        [SLOTS-1:0] ahead_in;
    list_state_t             entries   [SLOTS-1];
    // the last step's selects have no reader
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [SLOTS-2:0] ahead;
    /* verilator lint_on UNUSEDSIGNAL */
    pick_t                   pick;
    pick_t                   picks     [ step+1];

    if (step == 0) begin : g_first
      assign entries_in = order_r;
      assign ahead_in   = order_ahead_r;
      assign picks[0]   = pick;
    end else begin : g_later
      pick_t held_r[step];

      assign entries_in = g_step[step-1].entries;
      assign ahead_in   = g_step[step-1].ahead;
      always_ff @(posedge i_clk) begin
        if (!i_freeze) held_r <= g_step[step-1].picks;
      end
      assign picks[0:step-1] = held_r;
      assign picks[step] = pick;
    end

    hsd_kbest_step #(
        .SLOTS(SLOTS)
    ) u_step (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_freeze (i_freeze),
        .i_valid  (valid_r[TAP-1]),
        .i_entries(entries_in),
        .i_ahead  (ahead_in),
        .i_r2x8   (r2x8_r[TAP-1]),
        .i_apriori(apriori_r[TAP-1]),
        .o_pick   (pick),
        .o_entries(entries),
        .o_ahead  (ahead)
    );
  end

  // survivor gather
  pick_t                  picks_all  [K_BEST];
  survivor_t [K_BEST-1:0] gather_nxt;
  survivor_t [K_BEST-1:0] gather_r;

  assign picks_all[0:K_BEST-2] = g_step[K_BEST-2].picks;
  assign picks_all[K_BEST-1]   = '{index: g_step[K_BEST-2].entries[0].index, child: g_step[K_BEST-2].entries[0].head};

  always_comb begin
    for (int rank = 0; rank < K_BEST; rank++) begin
      gather_nxt[rank].valid = picks_all[rank].child.valid;
      gather_nxt[rank].pd = picks_all[rank].child.metric;
      gather_nxt[rank].path = '0;
      for (int level = 0; level < LEVEL; level++) begin
        gather_nxt[rank].path[level] = gather_paths[picks_all[rank].index][level];
      end
      gather_nxt[rank].path[LEVEL] = picks_all[rank].child.symbol;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) gather_r <= gather_nxt;
  end

  // pad to the level budget
  if (PAD == 0) begin : g_no_pad
    assign o_survivors = gather_r;
  end else begin : g_pad
    survivor_t [K_BEST-1:0] pad_r[PAD];

    always_ff @(posedge i_clk) begin
      if (!i_freeze) begin
        pad_r[0] <= gather_r;
        for (int stage = 1; stage < PAD; stage++) pad_r[stage] <= pad_r[stage-1];
      end
    end
    assign o_survivors = pad_r[PAD-1];
  end

  assign o_valid = valid_r[KBEST_DEPTH-1];
  assign o_overflow = overflow_r[KBEST_DEPTH-1];

`ifndef SYNTHESIS
  logic                   plain;
  logic [KBEST_DEPTH-1:0] plain_r;
  logic                   lists_ordered;
  logic                   ranks_unique;
  logic                   order_sorted;
  logic                   picks_sorted;
  logic                   survivors_sorted;

  // lists are sorted only when the level has no a priori weight
  assign plain = apriori_plain(i_apriori);

  always_ff @(posedge i_clk) begin
    if (!i_freeze) plain_r <= {plain_r[KBEST_DEPTH-2:0], plain};
  end

  // every valid list starts no later than its second child, and that one is no later than any front
  always_comb begin
    lists_ordered = 1'b1;
    for (int list = 0; list < K_BEST; list++) begin
      if (i_lists[list].valid && i_lists[list].next.valid) begin
        if (i_lists[list].next.metric < i_lists[list].head.metric) lists_ordered = 1'b0;
        if (i_lists[list].nearest.valid && i_lists[list].nearest.metric < i_lists[list].next.metric)
          lists_ordered = 1'b0;
        if (i_lists[list].toward.count != '0 && i_lists[list].toward.metric < i_lists[list].next.metric)
          lists_ordered = 1'b0;
        if (i_lists[list].away.count != '0 && i_lists[list].away.metric < i_lists[list].next.metric)
          lists_ordered = 1'b0;
      end
    end
  end

  always_comb begin
    ranks_unique = 1'b1;
    for (int list = 0; list < K_BEST; list++) begin
      for (int other = list + 1; other < K_BEST; other++) begin
        if (rank_r[list] == rank_r[other]) ranks_unique = 1'b0;
      end
    end
  end

  always_comb begin
    order_sorted = 1'b1;
    for (int slot = 1; slot < K_BEST; slot++) begin
      if (order_key(
              order_r[slot-1].head.valid, order_r[slot-1].head.metric, order_r[slot-1].index
          ) >= order_key(
              order_r[slot].head.valid, order_r[slot].head.metric, order_r[slot].index
          ))
        order_sorted = 1'b0;
    end
  end

  // a popped head is never below the one popped before it
  always_comb begin
    picks_sorted = 1'b1;
    for (int rank = 1; rank < K_BEST; rank++) begin
      if (picks_all[rank].child.valid &&
          (!picks_all[rank-1].child.valid || picks_all[rank].child.metric < picks_all[rank-1].child.metric))
        picks_sorted = 1'b0;
    end
  end

  // invalid survivors are always last
  always_comb begin
    survivors_sorted = 1'b1;
    for (int rank = 1; rank < K_BEST; rank++) begin
      if (o_survivors[rank].valid && !o_survivors[rank-1].valid) survivors_sorted = 1'b0;
      if (plain_r[KBEST_DEPTH-1] && o_survivors[rank].valid && o_survivors[rank].pd < o_survivors[rank-1].pd)
        survivors_sorted = 1'b0;
    end
  end

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && plain |-> lists_ordered);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ST_RANK-1] |-> ranks_unique);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ST_ORDER-1] |-> order_sorted);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ST_GATHER-2] && plain_r[ST_GATHER-2] |-> picks_sorted);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> survivors_sorted);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || !plain || lists_ordered);
  assert property (@(posedge i_clk) !i_rst_n || !valid_r[ST_RANK-1] || ranks_unique);
  assert property (@(posedge i_clk) !i_rst_n || !valid_r[ST_ORDER-1] || order_sorted);
  assert property (@(posedge i_clk) !i_rst_n || !valid_r[ST_GATHER-2] || !plain_r[ST_GATHER-2] || picks_sorted);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || survivors_sorted);
`endif

endmodule
