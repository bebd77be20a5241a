module hsd_enum_check
  import hsd_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int K_BEST  = hsd_pkg::K_BEST,
    parameter int PAM_MAX = hsd_pkg::PAM_MAX
    // verilator lint_on VARHIDDEN
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                o_valid,
    input child_list_t    [        K_BEST-1:0] o_lists,
    input logic           [          PD_W-1:0] o_r2x8,
    input level_apriori_t                      o_apriori,
    input logic           [$clog2(K_BEST)-1:0] i_track
);

  // the nearest symbol and up to K_BEST - 1 on each ray, never more than the constellation holds
  localparam int CHILDREN = (2 * K_BEST - 1 < PAM_MAX) ? 2 * K_BEST - 1 : PAM_MAX;
  localparam int COUNT_W = $clog2(CHILDREN + 2);

  // a list past its head and next
  typedef struct packed {
    logic   up;
    child_t nearest;
    ray_t   toward;
    ray_t   away;
  } walk_t;

  // list order: the least open front, ties to the nearest symbol, then toward, then away
  // verilator lint_off UNUSEDSIGNAL
  function automatic pick_e least_front(input walk_t list);
    pick_e best;
    logic [PM_W-1:0] best_metric;
    best = PICK_NONE;
    best_metric = '0;
    if (list.nearest.valid) begin
      best = PICK_NEAR;
      best_metric = list.nearest.metric;
    end
    if (list.toward.count != '0 && (best == PICK_NONE || list.toward.metric < best_metric)) begin
      best = PICK_TOWARD;
      best_metric = list.toward.metric;
    end
    if (list.away.count != '0 && (best == PICK_NONE || list.away.metric < best_metric)) best = PICK_AWAY;
    return best;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic walk_t walk_step(input walk_t list, input logic [PD_W-1:0] r2x8, input level_apriori_t setup);
    walk_t after;
    pick_e front;
    after = list;
    front = least_front(list);
    case (front)
      PICK_NEAR: after.nearest.valid = 1'b0;
      PICK_TOWARD: after.toward = ray_step(list.toward, list.up, r2x8, setup);
      PICK_AWAY: after.away = ray_step(list.away, !list.up, r2x8, setup);
      default: ;
    endcase
    return after;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic child_t walk_child(input walk_t list);
    pick_e front;
    front = least_front(list);
    case (front)
      PICK_NEAR: return list.nearest;
      PICK_TOWARD: return '{valid: 1'b1, metric: list.toward.metric, symbol: list.toward.symbol};
      PICK_AWAY: return '{valid: 1'b1, metric: list.away.metric, symbol: list.away.symbol};
      default: return '0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [K_BEST-1:0] list_ordered;
  logic [K_BEST-1:0] list_complete;
  logic              lists_least;
  logic              apriori_zero;

  // kinds of child in their tie order
  localparam logic [1:0] KIND_NEAR = 2'd0;
  localparam logic [1:0] KIND_TOWARD = 2'd1;
  localparam logic [1:0] KIND_AWAY = 2'd2;

  assign apriori_zero = o_apriori.weight == '0;

  // The list keeps its nearest symbol after emitting it, so the head and the next child are known as the
  // nearest symbol or a ray's next symbol. A front keeps its metric until it is emitted, so the fronts open at
  // each of the two emissions are the later of the two children and the fronts the list holds now.
  function automatic logic emissions_least(input child_list_t list);
    logic least;
    child_t emitted[2];
    logic signed [SYM_W+1:0] center;
    logic signed [SYM_W+1:0] step;
    logic signed [SYM_W+1:0] toward_next;
    logic signed [SYM_W+1:0] away_next;
    logic [1:0] kind[2];
    child_t front[2][3];
    center = (SYM_W + 2)'(list.nearest.symbol);
    step = list.up ? (SYM_W + 2)'(2) : -(SYM_W + 2)'(2);
    toward_next = center + step;
    away_next = center - step;
    least = 1'b1;
    emitted[0] = list.head;
    emitted[1] = list.next;
    for (int child = 0; child < 2; child++) begin
      logic signed [SYM_W+1:0] symbol;
      symbol = (SYM_W + 2)'(emitted[child].symbol);
      if (symbol == center) kind[child] = KIND_NEAR;
      else if ((symbol > center) == list.up) kind[child] = KIND_TOWARD;
      else kind[child] = KIND_AWAY;
      if (emitted[child].valid && kind[child] == KIND_TOWARD) begin
        if (symbol != toward_next) least = 1'b0;
        toward_next = toward_next + step;
      end
      if (emitted[child].valid && kind[child] == KIND_AWAY) begin
        if (symbol != away_next) least = 1'b0;
        away_next = away_next - step;
      end
    end

    // the fronts held after both emissions start where the emitted children end
    if (list.toward.count != '0 && (SYM_W + 2)'(list.toward.symbol) != toward_next) least = 1'b0;
    if (list.away.count != '0 && (SYM_W + 2)'(list.away.symbol) != away_next) least = 1'b0;

    front[1][KIND_NEAR] = list.nearest;
    front[1][KIND_TOWARD] = '{
        valid: list.toward.count != '0,
        metric: list.toward.metric,
        symbol: list.toward.symbol
    };
    front[1][KIND_AWAY] = '{valid: list.away.count != '0, metric: list.away.metric, symbol: list.away.symbol};
    front[0] = front[1];
    if (emitted[1].valid) front[0][kind[1]] = emitted[1];

    for (int child = 0; child < 2; child++) begin
      for (int other = 0; other < 3; other++) begin
        if (emitted[child].valid && 2'(other) != kind[child] && front[child][other].valid &&
            (front[child][other].metric < emitted[child].metric ||
             (front[child][other].metric == emitted[child].metric && 2'(other) < kind[child])))
          least = 1'b0;
      end
    end
    return !list.valid || least;
  endfunction

  for (genvar list = 0; list < K_BEST; list++) begin : g_list
    child_t               emitted        [CHILDREN+1];
    logic   [COUNT_W-1:0] emitted_count;
    logic   [COUNT_W-1:0] expected_count;
    logic                 distinct;
    logic                 in_range;

    // head and next first, then one emission per step, the last step must find the list empty
    assign emitted[0] = o_lists[list].head;
    assign emitted[1] = o_lists[list].next;
    walk_t first;

    assign first = '{
            up: o_lists[list].up,
            nearest: o_lists[list].nearest,
            toward: o_lists[list].toward,
            away: o_lists[list].away
        };

    for (genvar step = 0; step < CHILDREN - 1; step++) begin : g_step
      walk_t state;
      if (step == 0) begin : g_first
        assign state = first;
      end else begin : g_more
        assign state = walk_step(g_step[step-1].state, o_r2x8, o_apriori);
      end
      assign emitted[step+2] = walk_child(state);
    end

    always_comb begin
      logic signed [SYM_W+1:0] top;
      logic signed [SYM_W+1:0] nearest;
      logic signed [SYM_W+1:0] above;
      logic signed [SYM_W+1:0] below;
      logic [COUNT_W-1:0] size;
      top = (SYM_W + 2)'((1 << o_apriori.bits) - 1);
      size = (o_apriori.bits == 0) ? COUNT_W'(1) : COUNT_W'((1 << o_apriori.bits) > CHILDREN ? CHILDREN :
                                                           (1 << o_apriori.bits));
      list_ordered[list] = 1'b1;
      emitted_count = '0;
      distinct = 1'b1;
      in_range = 1'b1;
      for (int child = 0; child <= CHILDREN; child++) begin
        logic signed [SYM_W+1:0] symbol;
        symbol = (SYM_W + 2)'(emitted[child].symbol);
        if (child > 0 && emitted[child].valid &&
            (!emitted[child-1].valid || emitted[child].metric < emitted[child-1].metric))
          list_ordered[list] = 1'b0;
        emitted_count += COUNT_W'(emitted[child].valid);
        if (emitted[child].valid) begin
          if (o_apriori.bits == 0 ? symbol != '0 : (!symbol[0] || symbol > top || symbol < -top)) in_range = 1'b0;
          for (int other = 0; other < child; other++) begin
            if (emitted[other].valid && emitted[other].symbol == emitted[child].symbol) distinct = 1'b0;
          end
        end
      end

      // without a priori information the head is the nearest symbol, and the list holds it and every
      // symbol on either side up to K_BEST - 1
      nearest = (SYM_W + 2)'(o_lists[list].head.symbol);
      above   = (top - nearest) >>> 1;
      below   = (nearest + top) >>> 1;
      if (above > (SYM_W + 2)'(K_BEST - 1)) above = (SYM_W + 2)'(K_BEST - 1);
      if (below > (SYM_W + 2)'(K_BEST - 1)) below = (SYM_W + 2)'(K_BEST - 1);
      expected_count = (o_apriori.bits == 0) ? COUNT_W'(1) : COUNT_W'(1) + COUNT_W'(above) + COUNT_W'(below);

      if (!o_lists[list].valid) begin
        list_complete[list] = 1'b1;
        list_ordered[list]  = 1'b1;
      end else begin
        list_complete[list] = distinct && in_range && !emitted[CHILDREN].valid &&
            emitted_count >= ((size < COUNT_W'(K_BEST)) ? size : COUNT_W'(K_BEST)) &&
            (!apriori_zero || emitted_count == expected_count);
        if (!apriori_zero) list_ordered[list] = 1'b1;
      end
    end
  end

  // a proof checks one list chosen freely, a simulation every list
`ifdef FORMAL
  assign lists_least = emissions_least(o_lists[i_track]);
`else
  always_comb begin
    lists_least = 1'b1;
    for (int list = 0; list < K_BEST; list++) lists_least &= emissions_least(o_lists[list]);
  end
`endif

`ifndef FORMAL
  a_enum_children_least :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> lists_least);
  a_enum_children_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> &list_ordered);
  a_enum_children_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> &list_complete);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || &list_ordered);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || &list_complete);

  // the emission order more than doubles the enumerator proof's run time, so a proof includes it on request only
`ifdef HSD_PROVE_EMISSION_ORDER
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || lists_least);
`endif

endmodule
