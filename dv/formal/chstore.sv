module formal_chstore
  import hsd_pkg::*;
#(
    parameter  int TONE_COUNT = 4,
    parameter  int CLAIMS_MAX = 2,
    parameter  int CLAIM_W    = 3,
    localparam int PAIRS      = TONE_COUNT / 2,
    localparam int PAIR_W     = $clog2(PAIRS),
    localparam int COUNT_W    = $clog2(PAIRS + 1)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_claim,
    input logic [       1:0] i_discard,
    input logic              i_swap_request,
    input logic              i_write_valid,
    input logic              i_write_new_set,
    input logic              i_read_enable_next,
    input logic              i_read_bank_next,
    input logic [PAIR_W-1:0] i_read_pair_next,
    input logic              i_result_take,
    input logic              i_result_odd,
    input logic              i_freeze
);

  localparam int TAG_W = CLAIM_W + TONE_W;

  logic                                            started = 1'b0;
  logic                                            swap;
  logic                                            swap_ready;
  logic                                            active_next;
  logic    [                     1:0]              live_next;
  logic    [                     1:0][COUNT_W-1:0] pairs_next;
  logic                                            backlog_next;
  logic                                            claim_bank;
  logic                                            active_bank;
  logic    [                     1:0]              bank_live;
  logic    [                     1:0][COUNT_W-1:0] pairs_written;
  logic    [                     1:0][        2:0] bank_state;
  logic                                            write_backlog;
  logic                                            write_bank;
  logic    [              TONE_W-1:0]              write_tone;
  record_t                                         write_record;
  record_t                                         record;

  // sets in the qr, in claim order: the bank each claimed and its claim number
  logic    [             CLAIM_W-1:0]              claim_count_r;
  logic    [                     1:0][CLAIM_W-1:0] owner_claim_r;
  logic    [          CLAIMS_MAX-1:0]              queue_bank_r;
  logic    [          CLAIMS_MAX-1:0][CLAIM_W-1:0] queue_claim_r;
  logic    [$clog2(CLAIMS_MAX+1)-1:0]              queue_count_r;
  logic                                            set_open_r;
  logic                                            set_bank_r;
  logic    [             CLAIM_W-1:0]              set_claim_r;
  logic    [              TONE_W-1:0]              set_tone_r;
  logic    [             CLAIM_W-1:0]              write_claim;

  // the read of each cycle comes from the request made one cycle ahead, as the ingress registers it
  logic                                            read_enable;
  logic                                            read_bank;
  logic    [              PAIR_W-1:0]              read_pair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_enable <= 1'b0;
    end else begin
      read_enable <= i_read_enable_next;
    end
    read_bank <= i_read_bank_next;
    read_pair <= i_read_pair_next;
  end

  hsd_chstore #(
      .TONE_COUNT(TONE_COUNT),
      .CLAIMS_MAX(CLAIMS_MAX)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_claim           (i_claim),
      .i_discard         (i_discard),
      .i_swap_request    (i_swap_request),
      .o_swap            (swap),
      .o_claim_bank      (claim_bank),
      .o_active_bank     (active_bank),
      .o_bank_live       (bank_live),
      .o_pairs_written   (pairs_written),
      .o_bank_state      (bank_state),
      .o_active_next     (active_next),
      .o_live_next       (live_next),
      .o_pairs_next      (pairs_next),
      .i_write_valid     (i_write_valid),
      .i_write_bank      (write_bank),
      .i_write_tone      (write_tone),
      .i_write_record    (write_record),
      .o_write_backlog   (write_backlog),
      .o_backlog_next    (backlog_next),
      .i_read_enable     (read_enable),
      .i_read_bank       (read_bank),
      .i_read_pair       (read_pair),
      .i_read_enable_next(i_read_enable_next),
      .i_read_bank_next  (i_read_bank_next),
      .i_read_pair_next  (i_read_pair_next),
      .i_result_take     (i_result_take),
      .i_result_odd      (i_result_odd),
      .i_freeze          (i_freeze),
      .o_record          (record)
  );

  // a marked start swaps when the other bank holds a set
  assign swap_ready  = bank_live[!active_bank];

  // a record is the next tone of the open set, or tone 0 of the oldest set still waiting in the qr
  assign write_bank  = i_write_new_set ? queue_bank_r[0] : set_bank_r;
  assign write_claim = i_write_new_set ? queue_claim_r[0] : set_claim_r;
  assign write_tone  = i_write_new_set ? '0 : set_tone_r;

  // the record names its set and tone at both ends of the word, so a record pieced together shows
  function automatic record_t named_record(input logic [CLAIM_W-1:0] claim, input logic [TONE_W-1:0] tone);
    record_t value;
    value = '0;
    value.r_diag[0] = R_W'({claim, tone});
    value.inv_noise = $bits(recip_t)'({claim, tone});
    return value;
  endfunction

  function automatic logic [TAG_W-1:0] low_tag(input record_t value);
    return value.r_diag[0][TAG_W-1:0];
  endfunction

  function automatic logic [TAG_W-1:0] high_tag(input record_t value);
    return value.inv_noise[TAG_W-1:0];
  endfunction

  assign write_record = named_record(write_claim, write_tone);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_count_r   <= '0;
      queue_count_r <= '0;
      set_open_r    <= 1'b0;
    end else begin
      if (i_claim) begin
        claim_count_r <= claim_count_r + 1'b1;
        owner_claim_r[claim_bank] <= claim_count_r;
      end
      if (i_write_valid && i_write_new_set) begin
        for (int slot = 0; slot < CLAIMS_MAX - 1; slot++) begin
          queue_bank_r[slot]  <= queue_bank_r[slot+1];
          queue_claim_r[slot] <= queue_claim_r[slot+1];
        end
      end
      if (i_claim) begin
        queue_bank_r[queue_count_r-(i_write_valid&&i_write_new_set)]  <= claim_bank;
        queue_claim_r[queue_count_r-(i_write_valid&&i_write_new_set)] <= claim_count_r;
      end
      queue_count_r <= queue_count_r + i_claim - (i_write_valid && i_write_new_set);
      if (i_write_valid) begin
        set_open_r  <= write_tone != TONE_W'(TONE_COUNT - 1);
        set_bank_r  <= write_bank;
        set_claim_r <= write_claim;
        set_tone_r  <= write_tone + 1'b1;
      end
    end
  end

  // a read that the data port may make: the bank holds a live set whose pair is written
  logic             read_legal;
  logic             read_legal_r;
  logic             read_enable_r;
  logic [TAG_W-1:0] even_expected_r;
  logic [TAG_W-1:0] odd_expected_r;
  logic             hold_known_r;
  logic [TAG_W-1:0] hold_expected_r;
  logic             even_check_r;
  logic             odd_check_r;
  logic [TAG_W-1:0] result_expected_r;

  assign read_legal = read_enable && bank_live[read_bank] && pairs_written[read_bank] > COUNT_W'(read_pair);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_legal_r  <= 1'b0;
      read_enable_r <= 1'b0;
      hold_known_r  <= 1'b0;
      even_check_r  <= 1'b0;
      odd_check_r   <= 1'b0;
    end else begin
      read_legal_r <= read_legal;
      read_enable_r <= read_enable;
      even_expected_r <= {owner_claim_r[read_bank], TONE_W'({read_pair, 1'b0})};
      odd_expected_r <= {owner_claim_r[read_bank], TONE_W'({read_pair, 1'b1})};
      if (read_enable_r) begin
        hold_known_r <= read_legal_r;
        hold_expected_r <= odd_expected_r;
      end
      if (!i_freeze) begin
        even_check_r <= i_result_take && !i_result_odd && read_legal_r;
        odd_check_r <= i_result_take && i_result_odd && hold_known_r;
        result_expected_r <= i_result_odd ? hold_expected_r : even_expected_r;
      end
    end
  end

  logic record_whole;

  assign record_whole = !(even_check_r || odd_check_r) || (low_tag(
      record
  ) == result_expected_r && high_tag(
      record
  ) == result_expected_r);

  assert property (@(posedge i_clk) !i_rst_n || record_whole);

  // the store's contract: no claim with a swap, claims inside the qr bounded, records only for waiting or open sets,
  // no read while pairs back up, and the result register idle on the read cycle's freeze
  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (!(i_claim && i_swap_request && swap_ready));
    assume (!i_claim || queue_count_r < CLAIMS_MAX);
    assume (!(i_write_valid && i_write_new_set) || queue_count_r != '0);
    assume (!(i_write_valid && !i_write_new_set) || set_open_r);
    assume (!read_enable || !write_backlog);
    assume (!i_freeze || !read_enable_r);
  end

endmodule
