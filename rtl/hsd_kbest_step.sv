module hsd_kbest_step
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
#(
    parameter int SLOTS = K_BEST
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_freeze,
    input  logic                       i_valid,
    input  list_state_t                i_entries[  SLOTS],
    input  logic           [SLOTS-1:0] i_ahead,
    input  logic           [ PD_W-1:0] i_r2x8,
    input  level_apriori_t             i_apriori,
    output pick_t                      o_pick,
    output list_state_t                o_entries[SLOTS-1],
    output logic           [SLOTS-2:0] o_ahead
);

  list_state_t             advanced;
  child_t                  head;
  // a step of two lists has no selects to make
  /* verilator lint_off UNUSEDSIGNAL */
  pick_e                   front;
  /* verilator lint_on UNUSEDSIGNAL */
  list_state_t             entries_nxt[SLOTS-1];
  logic        [SLOTS-2:0] ahead_nxt;
  pick_t                   pick_nxt;

  // pop entry 0, its successor is already known as its next child
  hsd_list_advance u_advance (
      .i_state  (i_entries[0]),
      .i_r2x8   (i_r2x8),
      .i_apriori(i_apriori),
      .o_head   (head),
      .o_front  (front),
      .o_state  (advanced)
  );

  assign pick_nxt = '{index: i_entries[0].index, child: head};

  // place the advanced list; the last slot can never be popped again, so it is dropped
  always_comb begin
    for (int slot = 0; slot < SLOTS - 1; slot++) begin
      if (i_ahead[slot+1]) entries_nxt[slot] = i_entries[slot+1];
      else if (i_ahead[slot]) entries_nxt[slot] = advanced;
      else entries_nxt[slot] = i_entries[slot];
    end
  end

  // The comparisons of the next step are made here, against both lists that can lead it, so that
  // only the registered results drive the placement multiplexers there.
  if (SLOTS > 2) begin : g_ahead
    key_t             head_key             [1:SLOTS-1];
    key_t             second_key;
    key_t             popped_key;
    key_t             near_key;
    key_t             toward_key;
    key_t             away_key;
    key_t             none_key;
    logic             popped_before_second;
    logic [SLOTS-1:2] before_second;
    logic [SLOTS-2:1] before_near;
    logic [SLOTS-2:1] before_toward;
    logic [SLOTS-2:1] before_away;
    logic [SLOTS-2:1] before_none;
    logic [SLOTS-2:1] before_popped;

    for (genvar slot = 1; slot < SLOTS; slot++) begin : g_head
      assign head_key[slot] = order_key(i_entries[slot].head.valid, i_entries[slot].head.metric, i_entries[slot].index);
    end

    // slot 1 leads next
    assign second_key = order_key(i_entries[1].next.valid, i_entries[1].next.metric, i_entries[1].index);
    assign popped_key = order_key(i_entries[0].next.valid, i_entries[0].next.metric, i_entries[0].index);
    assign popped_before_second = popped_key < second_key;

    for (genvar slot = 2; slot < SLOTS; slot++) begin : g_second
      assign before_second[slot] = head_key[slot] < second_key;
    end

    // The popped list leads next. Every head is compared with each front that can become its next
    // child, and the list advance's choice only selects, so no comparison waits for another.
    assign near_key   = order_key(i_entries[0].next.valid, i_entries[0].nearest.metric, i_entries[0].index);
    assign toward_key = order_key(i_entries[0].next.valid, i_entries[0].toward.metric, i_entries[0].index);
    assign away_key   = order_key(i_entries[0].next.valid, i_entries[0].away.metric, i_entries[0].index);
    assign none_key   = order_key(1'b0, '0, i_entries[0].index);

    for (genvar slot = 1; slot < SLOTS - 1; slot++) begin : g_popped
      assign before_near[slot]   = head_key[slot] < near_key;
      assign before_toward[slot] = head_key[slot] < toward_key;
      assign before_away[slot]   = head_key[slot] < away_key;
      assign before_none[slot]   = head_key[slot] < none_key;
      always_comb begin
        case (front)
          PICK_NEAR: before_popped[slot] = before_near[slot];
          PICK_TOWARD: before_popped[slot] = before_toward[slot];
          PICK_AWAY: before_popped[slot] = before_away[slot];
          default: before_popped[slot] = before_none[slot];
        endcase
      end
    end

    // pick by where the advanced list goes
    always_comb begin
      ahead_nxt[0] = 1'b1;
      if (!i_ahead[1]) ahead_nxt[1] = before_popped[1];
      else if (i_ahead[2]) ahead_nxt[1] = before_second[2];
      else ahead_nxt[1] = popped_before_second;
      for (int slot = 2; slot < SLOTS - 1; slot++) begin
        if (!i_ahead[1]) ahead_nxt[slot] = before_popped[slot];
        else if (i_ahead[slot+1]) ahead_nxt[slot] = before_second[slot+1];
        else if (i_ahead[slot]) ahead_nxt[slot] = popped_before_second;
        else ahead_nxt[slot] = before_second[slot];
      end
    end
  end else begin : g_last
    assign ahead_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      o_pick <= pick_nxt;
      o_entries <= entries_nxt;
      o_ahead <= ahead_nxt;
    end
  end

`ifndef SYNTHESIS
  logic entries_sorted;
  logic slots_monotone;
  logic ahead_exact;
  logic plain;
  logic pop_ordered;

  always_comb begin
    entries_sorted = 1'b1;
    slots_monotone = 1'b1;
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (order_key(
              i_entries[slot-1].head.valid, i_entries[slot-1].head.metric, i_entries[slot-1].index
          ) >= order_key(
              i_entries[slot].head.valid, i_entries[slot].head.metric, i_entries[slot].index
          ))
        entries_sorted = 1'b0;
      if (i_ahead[slot] && !i_ahead[slot-1]) slots_monotone = 1'b0;
    end
  end

  // the select made a step early equals the comparison it replaces
  always_comb begin
    ahead_exact = i_ahead[0];
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (i_ahead[slot] != (order_key(
              i_entries[slot].head.valid, i_entries[slot].head.metric, i_entries[slot].index
          ) < order_key(
              i_entries[0].next.valid, i_entries[0].next.metric, i_entries[0].index
          )))
        ahead_exact = 1'b0;
    end
  end

  // only lists without a priori weights are sorted, and then the successor never sorts ahead of the popped head
  assign plain = apriori_plain(i_apriori);

  assign pop_ordered = !plain || !i_entries[0].next.valid ||
      (i_entries[0].head.valid && i_entries[0].next.metric >= i_entries[0].head.metric);

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> entries_sorted);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> slots_monotone);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ahead_exact);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> pop_ordered);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || entries_sorted);
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || ahead_exact);
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || pop_ordered);
`endif

endmodule
