module tb;

  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
  import tb_util_pkg::*;

  localparam int K = K_BEST;
  localparam int ROW_TOKENS = 12;
  localparam int SENT_BASE = N_LEVEL * ROW_TOKENS;
  localparam int SURVIVOR_TOKENS = 2 + N_LEVEL;
  localparam int EXPECT_BASE = SENT_BASE + 1 + N_LEVEL;
  localparam int TAIL_BASE = EXPECT_BASE + K * SURVIVOR_TOKENS;
  localparam int TONE_TOKENS = TAIL_BASE + 1;
  localparam int DEPTH = N_LEVEL * LEVEL_DEPTH;
  localparam int SIDE_W = 16;

  logic                     clk;
  logic                     rst_n;
  logic                     freeze;
  longint                   live;
  int                       passed;
  int                       failed;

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

  function automatic level_row_t row_of(int tone, int level);
    level_row_t row;
    int base;
    base = level * ROW_TOKENS;
    row = '0;
    row.cfg.bits = 3'(tones[tone][base]);
    row.cfg.stream = 2'(tones[tone][base+1]);
    row.z = Z_W'(tones[tone][base+2]);
    row.r_diag = REFF_W'(tones[tone][base+3]);
    for (int column = 0; column < N_STREAM - 1; column++) begin
      row.r_off[column].re = REFF_W'(tones[tone][base+4+2*column]);
      row.r_off[column].im = REFF_W'(tones[tone][base+5+2*column]);
    end
    row.inv_r.exponent = INVR_EXP_W'(tones[tone][base+10]);
    row.inv_r.mantissa = RECIP_MANT_W'(tones[tone][base+11]);
    return row;
  endfunction

  function automatic void tally(bit ok, string what, int tone, int rank);
    if (ok) passed++;
    else begin
      failed++;
      $error("tone %0d survivor %0d: %s", tone, rank, what);
    end
  endfunction

  task automatic check_tone(int tone);
    bit sent_ok;
    tally(out_side == SIDE_W'(tone), "sideband", tone, -1);
    tally(out_overflow == tones[tone][TAIL_BASE][0], "overflow", tone, -1);
    for (int rank = 0; rank < K; rank++) begin
      int base;
      bit valid;
      bit path_ok;
      base  = EXPECT_BASE + rank * SURVIVOR_TOKENS;
      valid = tones[tone][base] != 0;
      tally(out_survivors[rank].valid == valid, "valid", tone, rank);
      if (valid) begin
        tally(out_survivors[rank].pd == PD_W'(tones[tone][base+1]), $sformatf(
              "distance %0d, expected %0d", out_survivors[rank].pd, tones[tone][base+1]), tone, rank);
        path_ok = 1;
        for (int level = 0; level < N_LEVEL; level++) begin
          if (out_survivors[rank].path[level] != SYM_W'(tones[tone][base+2+level])) path_ok = 0;
        end
        tally(path_ok, "path", tone, rank);
      end
    end
    // without noise the sent symbols come first at distance 0
    if (tones[tone][SENT_BASE] != 0) begin
      sent_ok = out_survivors[0].valid && out_survivors[0].pd == '0;
      for (int level = 0; level < N_LEVEL; level++) begin
        if (out_survivors[0].path[level] != SYM_W'(tones[tone][SENT_BASE+1+level])) sent_ok = 0;
      end
      tally(sent_ok, "noise-free tone not detected", tone, 0);
    end
  endtask

  int     next_tone;
  int     presented;
  int     checked;
  int     pending    [$];
  longint accepted_at[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dut_valid <= 1'b0;
    end else if (!freeze) begin
      if (out_valid) begin
        if (pending.size() == 0) tally(0, "output without input", -1, -1);
        else begin
          tally(live - accepted_at[0] == longint'(DEPTH), "latency", pending[0], -1);
          check_tone(pending[0]);
          void'(pending.pop_front());
          void'(accepted_at.pop_front());
          checked <= checked + 1;
        end
      end
      if (dut_valid) begin
        pending.push_back(presented);
        accepted_at.push_back(live);
      end
      if (next_tone < tone_count && $urandom_range(99) < 70) begin
        for (int level = 0; level < N_LEVEL; level++) dut_rows[level] <= row_of(next_tone, level);
        dut_side  <= SIDE_W'(next_tone);
        presented <= next_tone;
        next_tone <= next_tone + 1;
        dut_valid <= 1'b1;
      end else begin
        dut_valid <= 1'b0;
      end
    end
  end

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
    next_tone = 0;
    checked = 0;
    dut_valid = 1'b0;
    repeat (10) @(posedge clk);
    wait (next_tone == tone_count && !dut_valid && pending.size() == 0);
    repeat (4) @(posedge clk);
    account(checked, 0, tone_count, passed, failed);
    finish_run(passed, failed, "tree");
  end

endmodule
