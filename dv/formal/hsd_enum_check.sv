module hsd_enum_check
  import hsd_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int K_BEST  = hsd_pkg::K_BEST,
    parameter int PAM_MAX = hsd_pkg::PAM_MAX
    // verilator lint_on VARHIDDEN
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        o_valid,
    input child_list_t    [K_BEST-1:0] o_lists,
    input logic           [  PD_W-1:0] o_r2x8,
    input level_apriori_t              o_apriori
);

  // the nearest symbol and up to K_BEST - 1 on each ray, never more than the constellation holds
  localparam int CHILDREN = (2 * K_BEST - 1 < PAM_MAX) ? 2 * K_BEST - 1 : PAM_MAX;
  localparam int COUNT_W = $clog2(CHILDREN + 2);

  // a list past its head and next, as the package expands it
  typedef struct packed {
    logic   up;
    child_t nearest;
    ray_t   toward;
    ray_t   away;
  } walk_t;

  function automatic walk_t walk_step(input walk_t list, input logic [PD_W-1:0] r2x8, input level_apriori_t setup);
    walk_t after;
    after = list;
    case (front_pick(list.nearest, list.toward, list.away))
      PICK_NEAR: after.nearest.valid = 1'b0;
      PICK_TOWARD: after.toward = ray_step(list.toward, list.up, r2x8, setup);
      PICK_AWAY: after.away = ray_step(list.away, !list.up, r2x8, setup);
      default: ;
    endcase
    return after;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic child_t walk_child(input walk_t list);
    case (front_pick(list.nearest, list.toward, list.away))
      PICK_NEAR: return list.nearest;
      PICK_TOWARD: return '{valid: 1'b1, metric: list.toward.metric, symbol: list.toward.symbol};
      PICK_AWAY: return '{valid: 1'b1, metric: list.away.metric, symbol: list.away.symbol};
      default: return '0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [K_BEST-1:0] list_ordered;
  logic [K_BEST-1:0] list_complete;
  logic              apriori_zero;

  assign apriori_zero = o_apriori.weight == '0;

  for (genvar list = 0; list < K_BEST; list++) begin : g_list
    child_t                    emitted[CHILDREN+1];
    logic        [COUNT_W-1:0] emitted_count;
    logic        [COUNT_W-1:0] expected_count;
    logic                      distinct;
    logic                      in_range;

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
      above = (top - nearest) >>> 1;
      below = (nearest + top) >>> 1;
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

`ifndef FORMAL
  a_enum_children_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> &list_ordered);
  a_enum_children_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> &list_complete);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || &list_ordered);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || &list_complete);

endmodule
