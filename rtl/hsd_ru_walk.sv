module hsd_ru_walk
  import hsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // front stages, the walk runs in the third
    input logic              i_s1_valid,
    input logic              i_s1_ppdu,
    input logic              i_s2_valid,
    input logic              i_s2_ppdu,
    input logic              i_s3_valid,
    input logic              i_s3_start,
    input logic              i_s3_ppdu,
    input logic [TONE_W-1:0] i_s3_tone,

    // active table copy
    output logic                     o_ru_read_enable,
    output logic      [RU_IDX_W-1:0] o_ru_read_address,
    input  ru_entry_t                i_ru_read_data,

    // entry of the third-stage tone
    output ru_entry_t                o_entry,
    output logic      [RU_IDX_W-1:0] o_index
);

  typedef enum logic [1:0] {
    READ_NONE,
    READ_FIRST,
    READ_SECOND,
    READ_WINDOW
  } read_e;

  localparam logic [RU_IDX_W-1:0] LAST_INDEX = '1;
  localparam logic [RU_IDX_W-1:0] THIRD_INDEX = RU_IDX_W'(2);

  read_e read_r;
  read_e read_nxt;
  logic [RU_IDX_W-1:0] read_address_r;

  // entries 0 to 2 of the table since the last ppdu start
  ru_entry_t [2:0] head_r;
  logic [2:0] head_ok_r;
  logic [2:0] head_ok_nxt;
  logic third_arrives;

  // walk state
  logic [RU_IDX_W-1:0] pointer_r;
  ru_entry_t current_r;
  ru_entry_t [1:0] window_r;
  ru_entry_t [1:0] window_nxt;
  logic [1:0] window_ok_r;
  logic [1:0] window_ok_nxt;

  logic restart;
  logic [RU_IDX_W-1:0] base_pointer;
  ru_entry_t base_current;
  ru_entry_t [1:0] base_window;
  logic [1:0] base_ok;
  logic step;
  logic need_fill;
  logic [RU_IDX_W-1:0] fill_address;

  assign restart = i_s3_valid && i_s3_start;
  assign third_arrives = read_r == READ_WINDOW && read_address_r == THIRD_INDEX;

  // a ppdu start may have switched the table, so it takes entry 1 from the read issued for it, other starts take
  // entries 0 to 2 from the head registers
  always_comb begin
    if (restart && i_s3_ppdu) begin
      base_pointer = '0;
      base_current = head_r[0];
      base_window[0] = i_ru_read_data;
      base_ok[0] = read_r == READ_SECOND;
      base_window[1] = i_ru_read_data;
      base_ok[1] = 1'b0;
    end else if (restart) begin
      base_pointer = '0;
      base_current = head_r[0];
      base_window[0] = head_r[1];
      base_ok[0] = head_ok_r[1];
      base_window[1] = head_ok_r[2] ? head_r[2] : i_ru_read_data;
      base_ok[1] = head_ok_r[1] && (head_ok_r[2] || third_arrives);
    end else begin
      // a window read lands in the first empty slot
      base_pointer = pointer_r;
      base_current = current_r;
      base_window[0] = window_ok_r[0] ? window_r[0] : i_ru_read_data;
      base_ok[0] = window_ok_r[0] || read_r == READ_WINDOW;
      base_window[1] = window_ok_r[1] ? window_r[1] : i_ru_read_data;
      base_ok[1] = window_ok_r[1] || (window_ok_r[0] && read_r == READ_WINDOW);
    end
  end

  // one step at most per tone, never onto an entry that was not read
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

  // reads issued after a ppdu start already see its table, so the entries of a ppdu start come first
  assign need_fill = !(base_ok[0] && base_ok[1]) || i_s3_valid;
  assign fill_address = base_pointer + RU_IDX_W'(1) + RU_IDX_W'(base_ok[0]) + RU_IDX_W'(base_ok[1]);

  always_comb begin
    o_ru_read_enable = 1'b1;
    if (i_s1_valid && i_s1_ppdu) begin
      read_nxt = READ_FIRST;
      o_ru_read_address = '0;
    end else if (i_s2_valid && i_s2_ppdu) begin
      read_nxt = READ_SECOND;
      o_ru_read_address = RU_IDX_W'(1);
    end else if (need_fill) begin
      read_nxt = READ_WINDOW;
      o_ru_read_address = fill_address;
    end else begin
      read_nxt = READ_NONE;
      o_ru_read_address = '0;
      o_ru_read_enable = 1'b0;
    end
  end

  always_comb begin
    head_ok_nxt = head_ok_r;
    if (read_r == READ_FIRST) begin
      head_ok_nxt = 3'b001;
    end
    if (read_r == READ_SECOND) begin
      head_ok_nxt[1] = 1'b1;
    end
    if (third_arrives && head_ok_r[1:0] == 2'b11) begin
      head_ok_nxt[2] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r         <= READ_NONE;
      read_address_r <= '0;
      head_r         <= '0;
      head_ok_r      <= '0;
      pointer_r      <= '0;
      current_r      <= '0;
      window_r       <= '0;
      window_ok_r    <= '0;
    end else begin
      read_r         <= read_nxt;
      read_address_r <= o_ru_read_address;
      head_ok_r      <= head_ok_nxt;
      pointer_r      <= o_index;
      current_r      <= o_entry;
      window_r       <= window_nxt;
      window_ok_r    <= window_ok_nxt;
      if (read_r == READ_FIRST) begin
        head_r[0] <= i_ru_read_data;
      end
      if (read_r == READ_SECOND) begin
        head_r[1] <= i_ru_read_data;
      end
      if (third_arrives && head_ok_r[1:0] == 2'b11) begin
        head_r[2] <= i_ru_read_data;
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // an entry is missing only when the read before was taken by a newer ppdu start, or before any table was read
  assert property (i_s3_valid && !base_ok[0] && !base_current.last && base_pointer != LAST_INDEX |->
                   read_r == READ_FIRST || !head_ok_r[0])
  else $error("hsd_ru_walk: next entry of entry %0d missing at tone %0d", base_pointer, i_s3_tone);

  assert property (window_ok_r[1] |-> window_ok_r[0])
  else $error("hsd_ru_walk: window filled out of order");

  assert property (read_r == READ_SECOND |-> restart && i_s3_ppdu)
  else $error("hsd_ru_walk: entry 1 arrived without its ppdu start");

  assert property (restart && i_s3_ppdu |-> head_ok_r[0])
  else $error("hsd_ru_walk: ppdu start without entry 0");

  cover property (restart && step);
  cover property (step && !window_ok_r[0]);
  cover property (i_s3_valid && base_pointer == LAST_INDEX);
  cover property (i_s3_valid && !base_ok[0] && !base_current.last && read_r == READ_FIRST);
`endif

endmodule
