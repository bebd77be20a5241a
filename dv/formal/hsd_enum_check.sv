module hsd_enum_check
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int K_BEST = hsd_pkg::K_BEST
    // verilator lint_on VARHIDDEN
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     o_valid,
    input child_list_t [K_BEST-1:0] o_lists,
    input logic        [  PD_W-1:0] o_r2x8
);

  // the first child and up to K_BEST - 1 on each ray
  localparam int CHILDREN = 2 * K_BEST - 1;
  localparam int COUNT_W = $clog2(CHILDREN + 1);

  logic [K_BEST-1:0] list_ordered;
  logic [K_BEST-1:0] list_complete;

  // walk every list with the merge's own list advance
  for (genvar list = 0; list < K_BEST; list++) begin : g_list
    list_state_t               state          [CHILDREN+2];
    child_t                    emitted        [CHILDREN+1];
    child_t                    first;
    logic        [COUNT_W-1:0] expected_count;
    logic        [COUNT_W-1:0] emitted_count;

    assign first = '{valid: o_lists[list].valid, distance: o_lists[list].distance, symbol: o_lists[list].symbol};
    assign state[0] = '{
            index: KIDX_W'(list),
            up: o_lists[list].up,
            head: first,
            next: first,
            toward: o_lists[list].toward,
            away: o_lists[list].away
        };

    for (genvar step = 0; step <= CHILDREN; step++) begin : g_step
      hsd_list_advance u_advance (
          .i_state(state[step]),
          .i_r2x8 (o_r2x8),
          .o_head (emitted[step]),
          .o_state(state[step+1])
      );
    end

    // the seed repeats the first child, so the list starts at emitted[1]
    always_comb begin
      list_ordered[list] = 1'b1;
      emitted_count = COUNT_W'(emitted[1].valid);
      for (int child = 2; child <= CHILDREN; child++) begin
        if (emitted[child].valid && (!emitted[child-1].valid || emitted[child].distance < emitted[child-1].distance))
          list_ordered[list] = 1'b0;
        emitted_count += COUNT_W'(emitted[child].valid);
      end
      expected_count = o_lists[list].valid ?
          COUNT_W'(1) + COUNT_W'(o_lists[list].toward.count) + COUNT_W'(o_lists[list].away.count) : '0;
      list_complete[list] = emitted_count == expected_count;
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
