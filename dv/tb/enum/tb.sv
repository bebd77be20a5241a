module enum_bench
  import hsd_pkg::*;
  import hsd_kbest_pkg::path_t;
  import tb_util_pkg::*;
  import tb_tree_pkg::*;
#(
    parameter int    LEVEL = 0,
    parameter int    K     = 16,
    parameter string NAME  = "enum_l0_k16"
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   freeze,
    input  longint live,
    output int     passed,
    output int     failed,
    output logic   done
);

  localparam int ROW_TOKENS = 12 + BITS_AXIS_MAX + 1;
  localparam int PARENT_TOKENS = 2 + N_LEVEL;
  localparam int LIST_TOKENS = 18;
  localparam int PARENT_BASE = ROW_TOKENS + 1;
  localparam int EXPECT_BASE = PARENT_BASE + K * PARENT_TOKENS;
  localparam int MASK_BASE = EXPECT_BASE + K * LIST_TOKENS;
  localparam int TAIL_BASE = MASK_BASE + K * LIST_TOKENS;
  localparam int TONE_TOKENS = TAIL_BASE + 3 + 2 * BITS_AXIS_MAX;
  localparam int LATENCY = ENUM_DEPTH;
  localparam int VALID_PERCENT = 85;
  localparam string INDEX_NAME = "parent";

  longint                    tones        [][];
  int                        tone_count;

  logic                      dut_valid;
  survivor_t      [   K-1:0] dut_parents;
  level_row_t                dut_row;
  logic                      dut_overflow;
  logic                      out_valid;
  child_list_t    [   K-1:0] out_lists;
  path_t          [   K-1:0] out_paths;
  logic           [PD_W-1:0] out_r2x8;
  level_apriori_t            out_apriori;
  logic                      out_overflow;

  hsd_enum #(
      .LEVEL (LEVEL),
      .K_BEST(K)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_freeze  (freeze),
      .i_valid   (dut_valid),
      .i_parents (dut_parents),
      .i_row     (dut_row),
      .i_overflow(dut_overflow),
      .o_valid   (out_valid),
      .o_lists   (out_lists),
      .o_paths   (out_paths),
      .o_r2x8    (out_r2x8),
      .o_apriori (out_apriori),
      .o_overflow(out_overflow)
  );

  initial begin
    passed = 0;
    failed = 0;
    tones = read_tokens(vector_path(NAME), TONE_TOKENS);
    tone_count = tones.size();
  end

  function automatic survivor_t parent_of(int tone, int parent);
    survivor_t survivor;
    int base;
    base = PARENT_BASE + parent * PARENT_TOKENS;
    survivor.valid = tones[tone][base] != 0;
    survivor.pd = PM_W'(tones[tone][base+1]);
    for (int level = 0; level < N_LEVEL; level++) survivor.path[level] = SYM_W'(tones[tone][base+2+level]);
    return survivor;
  endfunction

  function automatic longint signed_symbol(logic [SYM_W-1:0] symbol);
    return longint'($signed(symbol));
  endfunction

  // the list's fields in the order of the vectors
  function automatic void list_values(child_list_t list, output longint values[LIST_TOKENS]);
    values = '{
        longint'(list.valid),
        longint'(list.up),
        longint'(list.head.metric),
        signed_symbol(list.head.symbol),
        longint'(list.next.valid),
        longint'(list.next.metric),
        signed_symbol(list.next.symbol),
        longint'(list.nearest.valid),
        longint'(list.nearest.metric),
        signed_symbol(list.nearest.symbol),
        longint'(list.toward.metric),
        longint'(list.toward.delta),
        signed_symbol(list.toward.symbol),
        longint'(list.toward.count),
        longint'(list.away.metric),
        longint'(list.away.delta),
        signed_symbol(list.away.symbol),
        longint'(list.away.count)
    };
  endfunction

  // every specified field of one list, the vectors' mask marks the unspecified ones
  function automatic void check_list(int tone, int parent);
    longint values[LIST_TOKENS];
    string got;
    string want;
    bit ok;
    list_values(out_lists[parent], values);
    ok   = 1;
    got  = "";
    want = "";
    for (int field = 0; field < LIST_TOKENS; field++) begin
      longint expected;
      expected = tones[tone][EXPECT_BASE+parent*LIST_TOKENS+field];
      if (tones[tone][MASK_BASE+parent*LIST_TOKENS+field] != 0 && values[field] != expected) ok = 0;
      got  = $sformatf("%s %0d", got, values[field]);
      want = $sformatf("%s %0d", want, expected);
    end
    tally(ok, $sformatf("list fields differ: got%s, expected%s", got, want), tone, parent);
  endfunction

  function automatic void check_apriori(int tone);
    bit ok;
    int bits;
    bits = int'(tones[tone][TAIL_BASE+2]);
    ok   = out_apriori.bits == 3'(bits);
    for (int k = 0; k < BITS_AXIS_MAX; k++) begin
      // a hard bit past the level's bits has no meaning
      if (k < bits && out_apriori.hard[k] != tones[tone][TAIL_BASE+3+k][0]) ok = 0;
      if (longint'(out_apriori.weight[k]) != tones[tone][TAIL_BASE+3+BITS_AXIS_MAX+k]) ok = 0;
    end
    tally(ok, $sformatf("a priori setup differs: bits %0d hard %b", out_apriori.bits, out_apriori.hard), tone, -1);
  endfunction

  task automatic check_tone(int tone);
    tally(out_r2x8 == PD_W'(tones[tone][TAIL_BASE]), "8R^2", tone, -1);
    tally(out_overflow == tones[tone][TAIL_BASE+1][0], "overflow", tone, -1);
    check_apriori(tone);
    for (int parent = 0; parent < K; parent++) begin
      survivor_t source;
      bit path_ok;
      source  = parent_of(tone, parent);
      path_ok = 1;
      for (int level = 0; level < N_LEVEL; level++) begin
        if (out_paths[parent][level] !== ((level < LEVEL) ? source.path[level] : '0)) path_ok = 0;
      end
      tally(path_ok, "path", tone, parent);
      check_list(tone, parent);
    end
  endtask

  task automatic present(int tone);
    level_row_t row;
    row = row_from_tokens(tones[tone], 0);
    for (int k = 0; k < BITS_AXIS_MAX; k++) row.ap_llr[k] = LLR_W'(tones[tone][12+k]);
    row.ap_product = AP_PRODUCT_W'(tones[tone][12+BITS_AXIS_MAX]);
    dut_row <= row;
    for (int parent = 0; parent < K; parent++) dut_parents[parent] <= parent_of(tone, parent);
    dut_overflow <= tones[tone][ROW_TOKENS][0];
  endtask

  `include "tb_tone_flow.svh"

endmodule

module tb;

  import tb_util_pkg::*;

  logic   clk;
  logic   rst_n;
  logic   freeze;
  longint live;
  int     passed [5];
  int     failed [5];
  logic   done   [5];

  enum_bench #(
      .LEVEL(0),
      .K(16),
      .NAME("enum_l0_k16")
  ) bench_l0 (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .live(live),
      .passed(passed[0]),
      .failed(failed[0]),
      .done(done[0])
  );
  enum_bench #(
      .LEVEL(3),
      .K(16),
      .NAME("enum_l3_k16")
  ) bench_l3 (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .live(live),
      .passed(passed[1]),
      .failed(failed[1]),
      .done(done[1])
  );
  enum_bench #(
      .LEVEL(6),
      .K(16),
      .NAME("enum_l6_k16")
  ) bench_l6 (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .live(live),
      .passed(passed[2]),
      .failed(failed[2]),
      .done(done[2])
  );
  enum_bench #(
      .LEVEL(7),
      .K(16),
      .NAME("enum_l7_k16")
  ) bench_l7 (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .live(live),
      .passed(passed[3]),
      .failed(failed[3]),
      .done(done[3])
  );
  enum_bench #(
      .LEVEL(5),
      .K(4),
      .NAME("enum_l5_k4")
  ) bench_l5 (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .live(live),
      .passed(passed[4]),
      .failed(failed[4]),
      .done(done[4])
  );

  tb_harness #(
      .MID_RESET_START (1500),
      .MID_RESET_CYCLES(3),
      .WATCHDOG_CYCLES (200000)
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
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    repeat (4) @(posedge clk);
    total_passed = 0;
    total_failed = 0;
    account(bench_l0.checked, bench_l0.lost, bench_l0.tone_count, total_passed, total_failed);
    account(bench_l3.checked, bench_l3.lost, bench_l3.tone_count, total_passed, total_failed);
    account(bench_l6.checked, bench_l6.lost, bench_l6.tone_count, total_passed, total_failed);
    account(bench_l7.checked, bench_l7.lost, bench_l7.tone_count, total_passed, total_failed);
    account(bench_l5.checked, bench_l5.lost, bench_l5.tone_count, total_passed, total_failed);
    for (int bench = 0; bench < 5; bench++) begin
      total_passed += passed[bench];
      total_failed += failed[bench];
    end
    finish_run(total_passed, total_failed, "enumerator");
  end

endmodule
