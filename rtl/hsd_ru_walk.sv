module hsd_ru_walk
  import hsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // first front stage
    input logic              i_valid,
    input logic              i_start,
    input logic [TONE_W-1:0] i_tone,

    // active table copy
    input  logic                     i_copy_valid,
    input  ru_entry_t [         1:0] i_head,
    output logic                     o_ru_read_enable,
    output logic      [RU_IDX_W-1:0] o_ru_read_address,
    input  ru_entry_t                i_ru_read_data,

    // entry of the first-stage tone
    output ru_entry_t                o_entry,
    output logic      [RU_IDX_W-1:0] o_index
);

  localparam logic [RU_IDX_W-1:0] LAST_INDEX = '1;

  // walk state
  logic [RU_IDX_W-1:0] pointer_r;
  ru_entry_t current_r;
  ru_entry_t [1:0] window_r;
  ru_entry_t [1:0] window_nxt;
  logic [1:0] window_ok_r;
  logic [1:0] window_ok_nxt;
  logic read_r;

  logic restart;
  logic [RU_IDX_W-1:0] base_pointer;
  ru_entry_t base_current;
  ru_entry_t [1:0] base_window;
  logic [1:0] base_ok;
  logic step;

  assign restart = i_valid && i_start;

  // A start walks in the first cycle of its table, so it takes entries 0 and 1 from the head flops and drops any
  // read issued for the symbol before. A copy that was never written holds nothing known, so the walk stays at
  // entry 0 with an empty window and reads nothing until a commit makes a copy valid, which only a ppdu start does.
  always_comb begin
    if (!i_copy_valid) begin
      base_pointer = '0;
      base_current = '0;
      base_window = '0;
      base_ok = '0;
    end else if (restart) begin
      base_pointer = '0;
      base_current = i_head[0];
      base_window[0] = i_head[1];
      base_ok[0] = 1'b1;
      base_window[1] = i_ru_read_data;
      base_ok[1] = 1'b0;
    end else begin
      // a window read lands in the first empty slot
      base_pointer = pointer_r;
      base_current = current_r;
      base_window[0] = window_ok_r[0] ? window_r[0] : i_ru_read_data;
      base_ok[0] = window_ok_r[0] || read_r;
      base_window[1] = window_ok_r[1] ? window_r[1] : i_ru_read_data;
      base_ok[1] = window_ok_r[1] || (window_ok_r[0] && read_r);
    end
  end

  // one step at most per tone
  assign step = i_valid && i_copy_valid && base_ok[0] && !base_current.last && base_pointer != LAST_INDEX &&
      i_tone >= base_window[0].first_tone;

  assign o_entry = step ? base_window[0] : base_current;
  assign o_index = base_pointer + RU_IDX_W'(step);

  always_comb begin
    if (step) begin
      window_nxt[0] = base_window[1];
      window_ok_nxt[0] = base_ok[1];
      window_nxt[1] = base_window[1];
      window_ok_nxt[1] = 1'b0;
    end else begin
      window_nxt = base_window;
      window_ok_nxt = base_ok;
    end
  end

  // the next entry after the window, read whenever a slot is free or a tone may take one
  assign o_ru_read_enable  = i_copy_valid && (!(base_ok[0] && base_ok[1]) || i_valid);
  assign o_ru_read_address = base_pointer + RU_IDX_W'(1) + RU_IDX_W'(base_ok[0]) + RU_IDX_W'(base_ok[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r      <= 1'b0;
      pointer_r   <= '0;
      current_r   <= '0;
      window_r    <= '0;
      window_ok_r <= '0;
    end else begin
      read_r      <= o_ru_read_enable;
      pointer_r   <= o_index;
      current_r   <= o_entry;
      window_r    <= window_nxt;
      window_ok_r <= window_ok_nxt;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // the read of the next entry always lands before a tone needs it
  assert property (i_valid && i_copy_valid |-> base_ok[0] || base_current.last || base_pointer == LAST_INDEX)
  else $error("hsd_ru_walk: next entry of entry %0d missing at tone %0d", base_pointer, i_tone);

  assert property (i_valid && !i_start |-> i_tone != '0)
  else $error("hsd_ru_walk: tone 0 without a start");

  assert property (window_ok_r[1] |-> window_ok_r[0])
  else $error("hsd_ru_walk: window filled out of order");

  // a copy turns valid only with a ppdu start, which restarts the walk from the head flops
  assert property (i_copy_valid && !$past(i_copy_valid) |-> restart)
  else $error("hsd_ru_walk: table copy became valid without a symbol start");

  assert property (!i_copy_valid |-> !o_ru_read_enable && pointer_r == '0 && o_index == '0 && window_ok_r == '0)
  else $error("hsd_ru_walk: walk moved on a table copy that was never written");

  assert property (!$isunknown({o_ru_read_enable, o_ru_read_address, o_index}))
  else $error("hsd_ru_walk: read control unknown");

  cover property (restart && step);
  cover property (i_valid && !i_start && step && !window_ok_r[0]);
  cover property (restart ##1 restart && step);
  cover property (i_valid && base_pointer == LAST_INDEX);
  cover property (i_valid && !i_copy_valid);
`endif

endmodule
