module hsd_chstore
  import hsd_pkg::*;
#(
    parameter int TONE_COUNT = hsd_pkg::N_TONE,
    parameter int CLAIMS_MAX = SQR_DEPTH_MAX + 2,
    localparam int PAIRS = TONE_COUNT / 2,
    localparam int PAIR_W = $clog2(PAIRS),
    localparam int COUNT_W = $clog2(PAIRS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // set and bank events
    input  logic                    i_claim,
    input  logic [1:0]              i_discard,
    input  logic                    i_swap_request,
    output logic                    o_swap,
    output logic                    o_claim_bank,
    output logic                    o_active_bank,
    output logic [1:0]              o_bank_live,
    output logic [1:0][COUNT_W-1:0] o_pairs_written,
    output logic [1:0][        2:0] o_bank_state,

    // bank state after this cycle's events, a pair written now is not counted yet
    output logic                    o_active_next,
    output logic [1:0]              o_live_next,
    output logic [1:0][COUNT_W-1:0] o_pairs_next,

    // records from the qr
    input  logic                 i_write_valid,
    input  logic                 i_write_bank,
    input  logic    [TONE_W-1:0] i_write_tone,
    input  record_t              i_write_record,
    output logic                 o_write_backlog,
    output logic                 o_backlog_next,

    // detection reads, now and one cycle ahead
    input  logic                 i_read_enable,
    input  logic                 i_read_bank,
    input  logic    [PAIR_W-1:0] i_read_pair,
    input  logic                 i_read_enable_next,
    input  logic                 i_read_bank_next,
    input  logic    [PAIR_W-1:0] i_read_pair_next,
    input  logic                 i_result_take,
    input  logic                 i_result_odd,
    input  logic                 i_freeze,
    output record_t              o_record
);

  localparam int WORD_W = 2 * REC_W;
  localparam int PENDING_W = $clog2(CLAIMS_MAX + 1);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int BACKLOG_LIMIT = 2;
  localparam int GROUP_MACROS = 7;
  localparam int GROUPS = (STORE_MACROS_PER_BANK + GROUP_MACROS - 1) / GROUP_MACROS;

  localparam logic [2:0] STATE_INVALID = 3'd0;
  localparam logic [2:0] STATE_WRITING = 3'd1;
  localparam logic [2:0] STATE_READY = 3'd2;
  localparam logic [2:0] STATE_ACTIVE = 3'd3;
  localparam logic [2:0] STATE_ACTIVE_WRITING = 3'd4;

  typedef struct packed {
    logic              stale;
    logic              bank;
    logic [PAIR_W-1:0] pair;
    logic [WORD_W-1:0] word;
  } pair_entry_t;

  // bank bookkeeping
  logic active_r;
  logic active_nxt;
  logic [1:0] live_r;
  logic [1:0] live_nxt;
  logic [1:0][COUNT_W-1:0] count_r;
  logic [1:0][COUNT_W-1:0] count_nxt;
  logic [1:0][PENDING_W-1:0] pending_r;
  logic [1:0][PENDING_W-1:0] pending_nxt;
  logic [1:0] kill;
  logic [1:0] complete;
  logic claim_bank;
  logic swap_ready;
  logic swap;

  // record pairing
  logic first_record;
  logic record_live;
  logic even_valid_r;
  logic even_valid_nxt;
  logic even_bank_r;
  logic [PAIR_W-1:0] even_pair_r;
  record_t even_record_r;
  logic pair_push;
  pair_entry_t push_entry;

  // pair buffer
  pair_entry_t [FIFO_DEPTH-1:0] fifo_r;
  pair_entry_t [FIFO_DEPTH-1:0] fifo_nxt;
  logic [FIFO_COUNT_W-1:0] fifo_count_r;
  logic [FIFO_COUNT_W-1:0] fifo_count_nxt;
  logic [FIFO_COUNT_W-1:0] fifo_count_popped;
  logic head_valid;
  logic head_live;
  logic head_blocked;
  logic pop;
  logic write_go;

  // macro ports
  logic head_live_next;
  logic [1:0] read_select_next;
  logic [1:0] write_select_next;
  logic [1:0][PAIR_W-1:0] address_next;
  logic [1:0][WORD_W-1:0] bank_read;

  // Each group of macros of a bank takes its enable, write and address from
  // its own register copy, loaded a cycle ahead. One shared net would load
  // every macro of the bank and miss the clock without layout buffering.
  (* dont_touch = "true" *) logic [1:0][GROUPS-1:0] enable_copy_r;
  (* dont_touch = "true" *) logic [1:0][GROUPS-1:0] write_copy_r;
  (* dont_touch = "true" *) logic [1:0][GROUPS-1:0][PAIR_W-1:0] address_copy_r;

  // read result
  logic read_valid_r;
  logic read_bank_r;
  logic [WORD_W-1:0] read_word;
  record_t odd_record_r;
  record_t result_r;

  assign claim_bank = !active_r;
  assign swap_ready = live_r[!active_r];
  assign swap = i_swap_request && swap_ready;

  // bank states
  always_comb begin
    active_nxt = swap ? !active_r : active_r;

    kill = i_discard;
    if (swap) begin
      kill[active_r] = 1'b1;
    end
    if (i_claim) begin
      kill[claim_bank] = 1'b1;
    end

    live_nxt = live_r;
    if (swap) begin
      live_nxt[active_r] = 1'b0;
    end
    if (i_claim) begin
      live_nxt[claim_bank] = 1'b1;
    end
    live_nxt = live_nxt & ~i_discard;
  end

  // claims still inside the qr, a record is stale while its bank has one
  assign first_record = i_write_valid && i_write_tone == '0;

  always_comb begin
    pending_nxt = pending_r;
    if (i_claim) begin
      pending_nxt[claim_bank] = pending_nxt[claim_bank] + 1'b1;
    end
    if (first_record) begin
      pending_nxt[i_write_bank] = pending_nxt[i_write_bank] - 1'b1;
    end
  end

  assign record_live = i_write_valid && pending_nxt[i_write_bank] == '0 && live_nxt[i_write_bank];

  // pairing of even and odd records
  assign pair_push = record_live && i_write_tone[0];
  assign push_entry = '{
          stale: 1'b0,
          bank: i_write_bank,
          pair: i_write_tone[PAIR_W:1],
          word: {i_write_record, even_record_r}
      };

  always_comb begin
    even_valid_nxt = even_valid_r;
    if (kill[even_bank_r]) begin
      even_valid_nxt = 1'b0;
    end
    if (record_live) begin
      even_valid_nxt = !i_write_tone[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_live && !i_write_tone[0]) begin
      even_bank_r   <= i_write_bank;
      even_pair_r   <= i_write_tone[PAIR_W:1];
      even_record_r <= i_write_record;
    end
  end

  // pair buffer, reads take the port first
  assign head_valid = fifo_count_r != '0;
  assign head_live = head_valid && !fifo_r[0].stale;
  assign head_blocked = i_read_enable && i_read_bank == fifo_r[0].bank;
  assign write_go = head_live && !head_blocked;
  assign pop = head_valid && (write_go || !head_live);
  assign fifo_count_popped = fifo_count_r - FIFO_COUNT_W'(pop);

  always_comb begin
    fifo_nxt = fifo_r;
    if (pop) begin
      for (int slot = 0; slot < FIFO_DEPTH - 1; slot++) begin
        fifo_nxt[slot] = fifo_r[slot+1];
      end
    end
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      if (kill[fifo_nxt[slot].bank]) begin
        fifo_nxt[slot].stale = 1'b1;
      end
    end
    if (pair_push) begin
      fifo_nxt[fifo_count_popped[FIFO_COUNT_W-2:0]] = push_entry;
    end
    fifo_count_nxt = fifo_count_popped + FIFO_COUNT_W'(pair_push);
  end

  assign head_live_next  = fifo_count_nxt != '0 && !fifo_nxt[0].stale;

  assign o_write_backlog = fifo_count_r >= FIFO_COUNT_W'(BACKLOG_LIMIT);
  assign o_backlog_next  = fifo_count_nxt >= FIFO_COUNT_W'(BACKLOG_LIMIT);

  // written pairs per bank
  always_comb begin
    count_nxt = count_r;
    if (write_go) begin
      count_nxt[fifo_r[0].bank] = count_r[fifo_r[0].bank] + 1'b1;
    end
    if (i_claim) begin
      count_nxt[claim_bank] = '0;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign complete[bank] = count_r[bank] == COUNT_W'(PAIRS);

    always_comb begin
      if (!live_r[bank]) begin
        o_bank_state[bank] = STATE_INVALID;
      end else if (active_r == bank) begin
        o_bank_state[bank] = complete[bank] ? STATE_ACTIVE : STATE_ACTIVE_WRITING;
      end else begin
        o_bank_state[bank] = complete[bank] ? STATE_READY : STATE_WRITING;
      end
    end

    // A read wins the port. Otherwise the head of the pair buffer is written
    // when it is live and bound for this bank.
    assign read_select_next[bank]  = i_read_enable_next && i_read_bank_next == bank;
    assign write_select_next[bank] = head_live_next && fifo_nxt[0].bank == bank;
    assign address_next[bank]      = read_select_next[bank] ? i_read_pair_next : fifo_nxt[0].pair;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enable_copy_r[bank] <= '0;
        write_copy_r[bank]  <= '1;
      end else begin
        enable_copy_r[bank] <= {GROUPS{read_select_next[bank] || write_select_next[bank]}};
        write_copy_r[bank]  <= {GROUPS{!read_select_next[bank]}};
      end
    end

    always_ff @(posedge i_clk) begin
      address_copy_r[bank] <= {GROUPS{address_next[bank]}};
    end

    hsd_ram_sp #(
        .DEPTH (PAIRS),
        .WIDTH (WORD_W),
        .GROUPS(GROUPS)
    ) u_ram (
        .i_clk       (i_clk),
        .i_enable    (enable_copy_r[bank]),
        .i_write     (write_copy_r[bank]),
        .i_address   (address_copy_r[bank]),
        .i_write_data(fifo_r[0].word),
        .o_read_data (bank_read[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      live_r       <= '0;
      count_r      <= '0;
      pending_r    <= '0;
      even_valid_r <= 1'b0;
      fifo_count_r <= '0;
      read_valid_r <= 1'b0;
    end else begin
      active_r     <= active_nxt;
      live_r       <= live_nxt;
      count_r      <= count_nxt;
      pending_r    <= pending_nxt;
      even_valid_r <= even_valid_nxt;
      fifo_count_r <= fifo_count_nxt;
      read_valid_r <= i_read_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    fifo_r      <= fifo_nxt;
    read_bank_r <= i_read_bank;
  end

  // read result, the result register is the first frozen stage
  assign read_word = bank_read[read_bank_r];

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      odd_record_r <= read_word[WORD_W-1:REC_W];
    end
    if (!i_freeze) begin
      if (!i_result_take) begin
        result_r <= '0;
      end else if (i_result_odd) begin
        result_r <= odd_record_r;
      end else begin
        result_r <= read_word[REC_W-1:0];
      end
    end
  end

  assign o_swap = swap;

  // The ingress reads the active and the claimed bank from copies of its
  // own, one for its data side and one for its channel side, because the
  // bank register also drives the bookkeeping and the macro selects of both
  // banks.
  (* dont_touch = "true" *)logic active_copy_r;
  (* dont_touch = "true" *)logic claim_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_copy_r <= 1'b0;
      claim_copy_r  <= 1'b1;
    end else begin
      active_copy_r <= active_nxt;
      claim_copy_r  <= !active_nxt;
    end
  end

  assign o_claim_bank = claim_copy_r;
  assign o_active_bank = active_copy_r;
  assign o_bank_live = live_r;
  assign o_pairs_written = count_r;
  assign o_active_next = active_nxt;
  assign o_live_next = live_nxt;

  always_comb begin
    o_pairs_next = count_r;
    if (i_claim) begin
      o_pairs_next[claim_bank] = '0;
    end
  end
  assign o_record = result_r;

  // the record pair must fit the macros that the floorplan budgets
  if (STORE_MACROS_PER_BANK > STORE_MACRO_BUDGET) begin : g_tiling_check
    $error(
        "hsd_chstore: a word of %0d bits needs %0d macros of %0d bits per bank, the budget is %0d",
        STORE_WORD_W,
        STORE_MACROS_PER_BANK,
        MACRO_WIDTH,
        STORE_MACRO_BUDGET
    );
  end
  if (TONE_COUNT % 2 != 0 || TONE_COUNT > 2 ** TONE_W || TONE_COUNT < 4) begin : g_tone_check
    $error("hsd_chstore: TONE_COUNT %0d must be even, at least 4 and at most %0d", TONE_COUNT, 2 ** TONE_W);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (!(i_claim && swap))
  else $error("hsd_chstore: claim and swap in one cycle");

  assert property (first_record |-> pending_r[i_write_bank] != '0)
  else $error("hsd_chstore: first record of bank %0d without a claim", i_write_bank);

  assert property (i_claim |-> pending_r[claim_bank] != PENDING_W'(CLAIMS_MAX))
  else $error("hsd_chstore: more than %0d claims inside the qr", CLAIMS_MAX);

  assert property (pair_push |-> even_valid_r && even_bank_r == i_write_bank && even_pair_r == i_write_tone[PAIR_W:1])
  else $error("hsd_chstore: odd record of tone %0d without its even partner", i_write_tone);

  assert property (record_live && !i_write_tone[0] |-> !even_valid_r || kill[even_bank_r])
  else $error("hsd_chstore: even record of tone %0d overwrites an open pair", i_write_tone);

  assert property (pair_push |-> fifo_count_popped != FIFO_COUNT_W'(FIFO_DEPTH))
  else $error("hsd_chstore: pair buffer overflow");

  assert property (write_go |-> fifo_r[0].pair == count_r[fifo_r[0].bank][PAIR_W-1:0] &&
                   count_r[fifo_r[0].bank] != COUNT_W'(PAIRS))
  else $error("hsd_chstore: pair %0d written out of order", fifo_r[0].pair);

  // the copies loaded a cycle ahead must match this cycle's read and write
  for (genvar bank = 0; bank < 2; bank++) begin : g_copy_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enable_copy_r[bank] == {GROUPS{(i_read_enable && i_read_bank == bank) || (write_go && fifo_r[0].bank == bank)}})
    else $error("hsd_chstore: macro enable of bank %0d is not this cycle's access", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_copy_r[bank] == {GROUPS{!(i_read_enable && i_read_bank == bank)}})
    else $error("hsd_chstore: macro write flag of bank %0d is not this cycle's access", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enable_copy_r[bank][0] |-> address_copy_r[bank] == {GROUPS{write_copy_r[bank][0] ? fifo_r[0].pair : i_read_pair}})
    else $error("hsd_chstore: macro address of bank %0d is not this cycle's access", bank);
  end

  assert property (active_copy_r == active_r && claim_copy_r == claim_bank)
  else $error("hsd_chstore: an ingress copy of the bank differs from the bank register");

  assert property (i_freeze |-> !read_valid_r)
  else $error("hsd_chstore: read result reached the result register in a frozen cycle");

  assert property (i_result_take && !i_result_odd && !i_freeze |-> read_valid_r)
  else $error("hsd_chstore: even tone without a read result");


  cover property (o_write_backlog);
  cover property (head_live && head_blocked);
  cover property (swap && o_bank_state[!active_r] == STATE_WRITING);
`endif

endmodule
