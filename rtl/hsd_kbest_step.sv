module hsd_kbest_step
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    parameter int SLOTS = K_BEST
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_freeze,
    input  logic                   i_valid,
    input  list_state_t            i_entries[  SLOTS],
    input  logic        [PD_W-1:0] i_r2x8,
    output pick_t                  o_pick,
    output list_state_t            o_entries[SLOTS-1]
);

  list_state_t             advanced;
  child_t                  head;
  logic        [SLOTS-1:0] ahead;
  list_state_t             entries_nxt[SLOTS-1];
  pick_t                   pick_nxt;

  // pop entry 0, its successor is already known as its next child
  hsd_list_advance u_advance (
      .i_state(i_entries[0]),
      .i_r2x8 (i_r2x8),
      .o_head (head),
      .o_state(advanced)
  );

  assign pick_nxt = '{index: i_entries[0].index, child: head};

  // place the advanced list by one comparison per slot
  always_comb begin
    ahead[0] = 1'b1;
    for (int slot = 1; slot < SLOTS; slot++) begin
      ahead[slot] = order_key(i_entries[slot].head.valid, i_entries[slot].head.distance, i_entries[slot].index) <
          order_key(i_entries[0].next.valid, i_entries[0].next.distance, i_entries[0].index);
    end
  end

  // the last slot can never be popped again, so it is dropped
  always_comb begin
    for (int slot = 0; slot < SLOTS - 1; slot++) begin
      if (ahead[slot+1]) entries_nxt[slot] = i_entries[slot+1];
      else if (ahead[slot]) entries_nxt[slot] = advanced;
      else entries_nxt[slot] = i_entries[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      o_pick <= pick_nxt;
      o_entries <= entries_nxt;
    end
  end

`ifndef SYNTHESIS
  logic entries_sorted;
  logic slots_monotone;
  logic pop_ordered;

  always_comb begin
    entries_sorted = 1'b1;
    slots_monotone = 1'b1;
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (order_key(
              i_entries[slot-1].head.valid, i_entries[slot-1].head.distance, i_entries[slot-1].index
          ) >= order_key(
              i_entries[slot].head.valid, i_entries[slot].head.distance, i_entries[slot].index
          ))
        entries_sorted = 1'b0;
      if (ahead[slot] && !ahead[slot-1]) slots_monotone = 1'b0;
    end
  end

  // the successor never sorts ahead of the popped head
  assign pop_ordered = !i_entries[0].next.valid ||
      (i_entries[0].head.valid && i_entries[0].next.distance >= i_entries[0].head.distance);

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> entries_sorted);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> slots_monotone);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> pop_ordered);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || entries_sorted);
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || pop_ordered);
`endif

endmodule
