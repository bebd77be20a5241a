module tb;

  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
  import tb_util_pkg::*;
  import tb_tree_pkg::*;

  localparam int K = K_BEST;
  localparam int SENT_BASE = N_LEVEL * APRIORI_ROW_TOKENS;
  localparam int SURVIVOR_TOKENS = 2 + N_LEVEL;
  localparam int EXPECT_BASE = SENT_BASE + 1 + N_LEVEL;
  localparam int TAIL_BASE = EXPECT_BASE + K * SURVIVOR_TOKENS;
  localparam int TONE_TOKENS = TAIL_BASE + 1;
  localparam int DEPTH = N_LEVEL * LEVEL_DEPTH;
  localparam int SIDE_W = 16;
  localparam int LATENCY = DEPTH;
  localparam int VALID_PERCENT = 70;
  localparam string NAME = "tree";
  localparam string INDEX_NAME = "survivor";

  logic                     clk;
  logic                     rst_n;
  logic                     freeze;
  longint                   live;
  int                       passed;
  int                       failed;
  logic                     done;

  longint                   tones         [][];
  int                       tone_count;

  logic                     dut_valid;
  level_row_t [N_LEVEL-1:0] dut_rows;
  logic       [ SIDE_W-1:0] dut_side;
  logic                     out_valid;
  survivor_t  [      K-1:0] out_survivors;
  logic       [ SIDE_W-1:0] out_side;
  logic                     out_overflow;

  hsd_tree #(
      .SIDE_W(SIDE_W)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_freeze   ({N_LEVEL{freeze}}),
      .i_valid    (dut_valid),
      .i_rows     (dut_rows),
      .i_side     (dut_side),
      .o_valid    (out_valid),
      .o_survivors(out_survivors),
      .o_side     (out_side),
      .o_overflow (out_overflow)
  );

  initial begin
    tones = read_tokens(vector_path("tree"), TONE_TOKENS);
    tone_count = tones.size();
  end

  task automatic check_tone(int tone);
    bit sent_ok;
    tally(out_side == SIDE_W'(tone), "sideband", tone, -1);
    tally(out_overflow == tones[tone][TAIL_BASE][0], "overflow", tone, -1);
    for (int rank = 0; rank < K; rank++) begin
      string mismatch;
      mismatch = survivor_mismatch(out_survivors[rank], tones[tone], EXPECT_BASE + rank * SURVIVOR_TOKENS);
      tally(mismatch == "", mismatch, tone, rank);
    end
    // without noise or a priori information the sent symbols come first at metric 0
    if (tones[tone][SENT_BASE] != 0) begin
      sent_ok = out_survivors[0].valid && out_survivors[0].pd == '0;
      if (!path_matches(out_survivors[0].path, tones[tone], SENT_BASE + 1)) sent_ok = 0;
      tally(sent_ok, "noise-free tone not detected", tone, 0);
    end
  endtask

  task automatic present(int tone);
    for (int level = 0; level < N_LEVEL; level++)
      dut_rows[level] <= apriori_row_from_tokens(tones[tone], level * APRIORI_ROW_TOKENS);
    dut_side <= SIDE_W'(tone);
  endtask

  `include "tb_tone_flow.svh"

tb_harness #(
      .WATCHDOG_CYCLES(20000)
  ) harness (
      .clk   (clk),
      .rst_n (rst_n),
      .freeze(freeze),
      .live  (live)
  );

  initial begin
    void'($urandom(1));
    passed = 0;
    failed = 0;
    repeat (10) @(posedge clk);
    wait (done);
    repeat (4) @(posedge clk);
    account(checked, 0, tone_count, passed, failed);
    finish_run(passed, failed, "tree");
  end

endmodule
