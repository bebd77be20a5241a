module kbest_bench
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
  import tb_util_pkg::*;
  import tb_tree_pkg::*;
#(
    parameter int    LEVEL = 0,
    parameter int    K     = 16,
    parameter string NAME  = "kbest_l5_k16"
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   freeze,
    input  longint live,
    output int     passed,
    output int     failed,
    output logic   done
);

  localparam int LIST_TOKENS = 19;
  localparam int SURVIVOR_TOKENS = 2 + N_LEVEL;
  localparam int APRIORI_BASE = 2;
  localparam int LIST_BASE = APRIORI_BASE + APRIORI_TOKENS;
  localparam int PATH_BASE = LIST_BASE + K * LIST_TOKENS;
  localparam int EXPECT_BASE = PATH_BASE + K * N_LEVEL;
  localparam int TAIL_BASE = EXPECT_BASE + K * SURVIVOR_TOKENS;
  localparam int TONE_TOKENS = TAIL_BASE + 1;
  localparam int LATENCY = KBEST_DEPTH;
  localparam int VALID_PERCENT = 85;
  localparam string INDEX_NAME = "survivor";

  longint                    tones         [][];
  int                        tone_count;

  logic                      dut_valid;
  child_list_t    [   K-1:0] dut_lists;
  path_t          [   K-1:0] dut_paths;
  logic           [PD_W-1:0] dut_r2x8;
  level_apriori_t            dut_apriori;
  logic                      dut_overflow;
  logic                      out_valid;
  survivor_t      [   K-1:0] out_survivors;
  logic                      out_overflow;

  hsd_kbest #(
      .LEVEL (LEVEL),
      .K_BEST(K)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_freeze   (freeze),
      .i_valid    (dut_valid),
      .i_lists    (dut_lists),
      .i_paths    (dut_paths),
      .i_r2x8     (dut_r2x8),
      .i_apriori  (dut_apriori),
      .i_overflow (dut_overflow),
      .o_valid    (out_valid),
      .o_survivors(out_survivors),
      .o_overflow (out_overflow)
  );

  initial begin
    passed = 0;
    failed = 0;
    tones = read_tokens(vector_path(NAME), TONE_TOKENS);
    tone_count = tones.size();
  end

  function automatic child_t child_of(int tone, int base);
    return '{valid: tones[tone][base] != 0, metric: PM_W'(tones[tone][base+1]), symbol: SYM_W'(tones[tone][base+2])};
  endfunction

  function automatic ray_t ray_of(int tone, int base);
    ray_t ray;
    ray = '{
        metric: PM_W'(tones[tone][base]),
        delta: PD_W'(tones[tone][base+1]),
        symbol: SYM_W'(tones[tone][base+2]),
        count: KIDX_W'(tones[tone][base+3])
    };
    return ray;
  endfunction

  function automatic child_list_t list_of(int tone, int list);
    child_list_t value;
    int base;
    base = LIST_BASE + list * LIST_TOKENS;
    value.valid = tones[tone][base] != 0;
    value.up = tones[tone][base+1][0];
    value.head = child_of(tone, base + 2);
    value.next = child_of(tone, base + 5);
    value.nearest = child_of(tone, base + 8);
    value.toward = ray_of(tone, base + 11);
    value.away = ray_of(tone, base + 15);
    return value;
  endfunction

  function automatic path_t path_of(int tone, int list);
    path_t path;
    for (int level = 0; level < N_LEVEL; level++) path[level] = SYM_W'(tones[tone][PATH_BASE+list*N_LEVEL+level]);
    return path;
  endfunction

  task automatic check_tone(int tone);
    tally(out_overflow == tones[tone][TAIL_BASE][0], "overflow", tone, -1);
    for (int rank = 0; rank < K; rank++) begin
      string mismatch;
      mismatch = survivor_mismatch(out_survivors[rank], tones[tone], EXPECT_BASE + rank * SURVIVOR_TOKENS);
      tally(mismatch == "", mismatch, tone, rank);
    end
  endtask

  task automatic present(int tone);
    for (int list = 0; list < K; list++) begin
      dut_lists[list] <= list_of(tone, list);
      dut_paths[list] <= path_of(tone, list);
    end
    dut_r2x8 <= PD_W'(tones[tone][0]);
    dut_apriori <= apriori_from_tokens(tones[tone], APRIORI_BASE);
    dut_overflow <= tones[tone][1][0];
  endtask

  `include "tb_tone_flow.svh"

endmodule

module tb;

  import tb_util_pkg::*;

  logic   clk;
  logic   rst_n;
  logic   freeze;
  longint live;
  int     passed [2];
  int     failed [2];
  logic   done   [2];

  kbest_bench #(
      .LEVEL(5),
      .K(16),
      .NAME("kbest_l5_k16")
  ) bench_k16 (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .live(live),
      .passed(passed[0]),
      .failed(failed[0]),
      .done(done[0])
  );
  kbest_bench #(
      .LEVEL(2),
      .K(4),
      .NAME("kbest_l2_k4")
  ) bench_k4 (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .live(live),
      .passed(passed[1]),
      .failed(failed[1]),
      .done(done[1])
  );


  tb_harness #(
      .MID_RESET_START (1200),
      .MID_RESET_CYCLES(3),
      .WATCHDOG_CYCLES (100000)
  ) harness (
      .clk   (clk),
      .rst_n (rst_n),
      .freeze(freeze),
      .live  (live)
  );

  initial begin
    int total_passed;
    int total_failed;
    void'($urandom(1));
    repeat (10) @(posedge clk);
    wait (done[0] && done[1]);
    repeat (4) @(posedge clk);
    total_passed = 0;
    total_failed = 0;
    account(bench_k16.checked, bench_k16.lost, bench_k16.tone_count, total_passed, total_failed);
    account(bench_k4.checked, bench_k4.lost, bench_k4.tone_count, total_passed, total_failed);
    for (int bench = 0; bench < 2; bench++) begin
      total_passed += passed[bench];
      total_failed += failed[bench];
    end
    finish_run(total_passed, total_failed, "k-best");
  end

endmodule
