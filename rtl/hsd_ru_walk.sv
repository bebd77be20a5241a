module hsd_ru_walk
  import hsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // front stages, the walk runs in the third
    input logic              i_s1_valid,
    input logic              i_s1_ppdu,
    input logic              i_s2_valid,
    input logic              i_s2_start,
    input logic              i_s2_ppdu,
    input logic              i_s3_valid,
    input logic              i_s3_start,
    input logic [TONE_W-1:0] i_s3_tone,

    // active table copy
    output logic                     o_ru_read_enable,
    output logic      [RU_IDX_W-1:0] o_ru_read_address,
    input  ru_entry_t                i_ru_read_data,

    // entry of the third-stage tone
    output ru_entry_t                o_entry,
    output logic      [RU_IDX_W-1:0] o_index
);

  typedef enum logic [2:0] {
    FETCH_NONE,
    FETCH_FIRST,
    FETCH_SECOND,
    FETCH_THIRD,
    FETCH_WINDOW
  } fetch_e;

  localparam logic [RU_IDX_W-1:0] LAST_INDEX = '1;

  fetch_e fetch_r;
  fetch_e fetch_nxt;
  logic [RU_IDX_W-1:0] pointer_r;
  ru_entry_t current_r;
  ru_entry_t [1:0] window_r;
  ru_entry_t [1:0] window_nxt;
  logic [1:0] window_ok_r;
  logic [1:0] window_ok_nxt;
  ru_entry_t first_r;
  ru_entry_t second_r;

  logic restart;
  logic [RU_IDX_W-1:0] base_pointer;
  ru_entry_t base_current;
  ru_entry_t [1:0] base_window;
  logic [1:0] base_ok;
  logic step;

  logic need_first;
  logic need_second;
  logic need_third;
  logic need_fill;
  logic [RU_IDX_W-1:0] fill_address;

  // entries 0 and 1 are kept for restarts, entry 2 is fetched one cycle ahead
  assign restart = i_s3_valid && i_s3_start;

  always_comb begin
    if (restart) begin
      base_pointer = '0;
      base_current = first_r;
      base_window[0] = fetch_r == FETCH_SECOND ? i_ru_read_data : second_r;
      base_ok[0] = 1'b1;
      base_window[1] = i_ru_read_data;
      base_ok[1] = fetch_r == FETCH_THIRD;
    end else begin
      // a window fetch lands in the first empty slot
      base_pointer = pointer_r;
      base_current = current_r;
      base_window[0] = window_ok_r[0] ? window_r[0] : i_ru_read_data;
      base_ok[0] = window_ok_r[0] || fetch_r == FETCH_WINDOW;
      base_window[1] = window_ok_r[1] ? window_r[1] : i_ru_read_data;
      base_ok[1] = window_ok_r[1] || (window_ok_r[0] && fetch_r == FETCH_WINDOW);
    end
  end

  // one step at most per tone
  assign step = i_s3_valid && base_ok[0] && !base_current.last && base_pointer != LAST_INDEX &&
      i_s3_tone >= base_window[0].first_tone;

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

  // fetch order: entries for a restart first, then the window
  assign need_second = i_s2_valid && i_s2_ppdu;
  assign need_first = i_s1_valid && i_s1_ppdu;
  assign need_third = i_s2_valid && i_s2_start;
  assign need_fill = !(base_ok[0] && base_ok[1]) || i_s3_valid;
  assign fill_address = base_pointer + RU_IDX_W'(1) + RU_IDX_W'(base_ok[0]) + RU_IDX_W'(base_ok[1]);

  always_comb begin
    o_ru_read_enable = 1'b1;
    if (need_second) begin
      fetch_nxt = FETCH_SECOND;
      o_ru_read_address = RU_IDX_W'(1);
    end else if (need_first) begin
      fetch_nxt = FETCH_FIRST;
      o_ru_read_address = '0;
    end else if (need_third) begin
      fetch_nxt = FETCH_THIRD;
      o_ru_read_address = RU_IDX_W'(2);
    end else if (need_fill) begin
      fetch_nxt = FETCH_WINDOW;
      o_ru_read_address = fill_address;
    end else begin
      fetch_nxt = FETCH_NONE;
      o_ru_read_address = '0;
      o_ru_read_enable = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r     <= FETCH_NONE;
      pointer_r   <= '0;
      current_r   <= '0;
      window_r    <= '0;
      window_ok_r <= '0;
      first_r     <= '0;
      second_r    <= '0;
    end else begin
      fetch_r     <= fetch_nxt;
      pointer_r   <= o_index;
      current_r   <= o_entry;
      window_r    <= window_nxt;
      window_ok_r <= window_ok_nxt;
      if (fetch_r == FETCH_FIRST) begin
        first_r <= i_ru_read_data;
      end
      if (fetch_r == FETCH_SECOND) begin
        second_r <= i_ru_read_data;
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // only a ppdu start during a walk that is one entry behind can miss the next entry
  assert property (i_s3_valid |-> base_ok[0] || base_current.last || base_pointer == LAST_INDEX)
  else $error("hsd_ru_walk: next entry of entry %0d missing at tone %0d", base_pointer, i_s3_tone);

  assert property (window_ok_r[1] |-> window_ok_r[0])
  else $error("hsd_ru_walk: window filled out of order");

  assert property (fetch_r == FETCH_SECOND |-> restart)
  else $error("hsd_ru_walk: entry 1 arrived without a restart");

  assert property (fetch_r == FETCH_THIRD |-> restart)
  else $error("hsd_ru_walk: entry 2 arrived without a restart");

  cover property (restart && step);
  cover property (step && !window_ok_r[0]);
  cover property (i_s3_valid && base_pointer == LAST_INDEX);
`endif

endmodule
