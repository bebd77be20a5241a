module hsd_chstore_check
  import hsd_pkg::*;
#(
    parameter  int TONE_COUNT = hsd_pkg::N_TONE,
    localparam int PAIRS      = TONE_COUNT / 2,
    localparam int PAIR_W     = $clog2(PAIRS),
    localparam int COUNT_W    = $clog2(PAIRS + 1)
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_claim,
    input logic                              o_claim_bank,
    input logic    [       1:0]              o_bank_live,
    input logic    [       1:0][COUNT_W-1:0] o_pairs_written,
    input logic                              i_write_valid,
    input logic                              i_write_bank,
    input logic    [TONE_W-1:0]              i_write_tone,
    input record_t                           i_write_record,
    input logic                              i_read_enable,
    input logic                              i_read_bank,
    input logic    [PAIR_W-1:0]              i_read_pair,
    input logic                              i_result_take,
    input logic                              i_result_odd,
    input logic                              i_freeze,
    input record_t                           o_record
);

  // records of the set that owns each bank, kept by the rule of the channel store chapter: a record is
  // dropped while its bank has a claim whose first record has not arrived, or when the bank is invalid
  record_t              shadow         [2] [TONE_COUNT];
  int                   pending        [2];
  logic                 write_r;
  logic                 write_kept_r;
  logic                 write_bank_r;
  logic    [TONE_W-1:0] write_tone_r;
  record_t              write_record_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending[0] <= 0;
      pending[1] <= 0;
      write_r <= 1'b0;
    end else begin
      int count[2];
      count = pending;
      if (i_claim) count[o_claim_bank] += 1;
      if (i_write_valid && i_write_tone == '0) count[i_write_bank] -= 1;
      pending <= count;
      write_r <= i_write_valid;
      write_kept_r <= i_write_valid && count[i_write_bank] == 0;
      write_bank_r <= i_write_bank;
      write_tone_r <= i_write_tone;
      write_record_r <= i_write_record;
    end
  end

  // the bank's liveness after the write's cycle decides, which the store shows one cycle later
  always_ff @(posedge i_clk) begin
    if (write_r && write_kept_r && o_bank_live[write_bank_r]) shadow[write_bank_r][write_tone_r] <= write_record_r;
  end

  // a read the data port may make, and the record each tone of the pair gets
  logic    read_legal;
  logic    read_legal_r;
  logic    read_enable_r;
  record_t even_expected_r;
  record_t odd_expected_r;
  logic    hold_known_r;
  record_t hold_expected_r;
  logic    check_r;
  record_t result_expected_r;

  assign read_legal = i_read_enable && o_bank_live[i_read_bank] && o_pairs_written[i_read_bank] > COUNT_W'(i_read_pair);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_legal_r <= 1'b0;
      read_enable_r <= 1'b0;
      hold_known_r <= 1'b0;
      check_r <= 1'b0;
    end else begin
      read_legal_r <= read_legal;
      read_enable_r <= i_read_enable;
      even_expected_r <= shadow[i_read_bank][{i_read_pair, 1'b0}];
      odd_expected_r <= shadow[i_read_bank][{i_read_pair, 1'b1}];
      if (read_enable_r) begin
        hold_known_r <= read_legal_r;
        hold_expected_r <= odd_expected_r;
      end
      if (!i_freeze) begin
        check_r <= i_result_take && (i_result_odd ? hold_known_r : read_legal_r);
        result_expected_r <= i_result_odd ? hold_expected_r : even_expected_r;
      end
    end
  end

  logic record_whole;

  assign record_whole = !check_r || o_record == result_expected_r;

`ifndef FORMAL
  a_chstore_record_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r |-> o_record == result_expected_r);
`endif

  // one-expression form
  assert property (@(posedge i_clk) !i_rst_n || record_whole);

endmodule
