module enum_bench
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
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

  localparam int ROW_TOKENS = 12;
  localparam int PARENT_TOKENS = 2 + N_LEVEL;
  localparam int LIST_TOKENS = 11;
  localparam int EXPECT_TOKENS = 1 + 2 * LIST_TOKENS;
  localparam int PARENT_BASE = ROW_TOKENS + 1;
  localparam int EXPECT_BASE = PARENT_BASE + K * PARENT_TOKENS;
  localparam int TAIL_BASE = EXPECT_BASE + K * EXPECT_TOKENS;
  localparam int TONE_TOKENS = TAIL_BASE + 2;
  localparam longint SAT = longint'(PD_SAT);
  localparam int LATENCY = ENUM_DEPTH;
  localparam int VALID_PERCENT = 85;
  localparam string INDEX_NAME = "parent";

  longint                 tones        [][];
  int                     tone_count;

  logic                   dut_valid;
  survivor_t   [   K-1:0] dut_parents;
  level_row_t             dut_row;
  logic                   dut_overflow;
  logic                   out_valid;
  child_list_t [   K-1:0] out_lists;
  path_t       [   K-1:0] out_paths;
  logic        [PD_W-1:0] out_r2x8;
  logic                   out_overflow;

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
    survivor.pd = PD_W'(tones[tone][base+1]);
    for (int level = 0; level < N_LEVEL; level++) survivor.path[level] = SYM_W'(tones[tone][base+2+level]);
    return survivor;
  endfunction

  function automatic longint signed_symbol(logic [SYM_W-1:0] symbol);
    return longint'($signed(symbol));
  endfunction

  // fields of the output list against one set of expected tokens
  function automatic void check_fields(int tone, int parent, int base, bit strict, string tag);
    child_list_t list;
    bit ok;
    list = out_lists[parent];
    ok = list.distance == PD_W'(tones[tone][base]) && signed_symbol(list.symbol) == tones[tone][base+1] &&
        list.up == tones[tone][base+2][0];
    // a ray's first symbol wraps in its field when the ray is empty
    ok &= list.toward.symbol == SYM_W'(tones[tone][base+5]) && list.toward.count == tones[tone][base+6];
    ok &= list.away.symbol == SYM_W'(tones[tone][base+9]) && list.away.count == tones[tone][base+10];
    if (strict || list.toward.count != 0) ok &= list.toward.distance == PD_W'(tones[tone][base+3]);
    if (strict || (list.toward.count != 0 && tones[tone][base+3] != SAT))
      ok &= list.toward.delta == PD_W'(tones[tone][base+4]);
    if (strict || list.away.count != 0) ok &= list.away.distance == PD_W'(tones[tone][base+7]);
    if (strict || (list.away.count != 0 && tones[tone][base+7] != SAT))
      ok &= list.away.delta == PD_W'(tones[tone][base+8]);
    tally(ok, $sformatf(
          "%s list fields differ: got %0d %0d %0d / %0d %0d %0d %0d / %0d %0d %0d %0d",
          tag,
          list.distance,
          signed_symbol(
              list.symbol
          ),
          list.up,
          list.toward.distance,
          list.toward.delta,
          signed_symbol(
              list.toward.symbol
          ),
          list.toward.count,
          list.away.distance,
          list.away.delta,
          signed_symbol(
              list.away.symbol
          ),
          list.away.count
          ), tone, parent);
  endfunction

  function automatic longint direct_distance(longint distance, longint b, longint r, longint symbol);
    longint error;
    longint total;
    error = b - r * symbol;
    total = distance + error * error;
    return (total > SAT) ? SAT : total;
  endfunction

  // expand the list by the ray rules and hold every child against the direct metric
  function automatic void check_expansion(int tone, int parent);
    child_list_t list;
    longint distances[$];
    longint symbols[$];
    longint points[$];
    longint ray_distance[2];
    longint ray_delta[2];
    longint ray_symbol[2];
    longint ray_count[2];
    longint ray_step[2];
    longint b;
    longint r;
    longint parent_distance;
    int bits;
    int top;
    int size;
    int expected_length;
    bit ordered;
    bit in_range;
    bit unique_symbols;
    bit exact;
    bit closest;
    list = out_lists[parent];
    b = tones[tone][EXPECT_BASE+parent*EXPECT_TOKENS];
    r = tones[tone][3];
    parent_distance = tones[tone][PARENT_BASE+parent*PARENT_TOKENS+1];
    bits = int'(tones[tone][0]);
    top = (1 << bits) - 1;
    size = 1 << bits;
    distances.push_back(longint'(list.distance));
    symbols.push_back(signed_symbol(list.symbol));
    ray_distance[0] = longint'(list.toward.distance);
    ray_delta[0] = longint'(list.toward.delta);
    ray_symbol[0] = signed_symbol(list.toward.symbol);
    ray_count[0] = longint'(list.toward.count);
    ray_step[0] = list.up ? 2 : -2;
    ray_distance[1] = longint'(list.away.distance);
    ray_delta[1] = longint'(list.away.delta);
    ray_symbol[1] = signed_symbol(list.away.symbol);
    ray_count[1] = longint'(list.away.count);
    ray_step[1] = -ray_step[0];
    forever begin
      int pick;
      if (ray_count[0] == 0 && ray_count[1] == 0) break;
      pick = (ray_count[0] != 0 && (ray_count[1] == 0 || ray_distance[0] <= ray_distance[1])) ? 0 : 1;
      distances.push_back(ray_distance[pick]);
      symbols.push_back(ray_symbol[pick]);
      ray_distance[pick] = ray_distance[pick] + ray_delta[pick];
      if (ray_distance[pick] > SAT) ray_distance[pick] = SAT;
      ray_delta[pick] = ray_delta[pick] + longint'(out_r2x8);
      if (ray_delta[pick] > SAT) ray_delta[pick] = SAT;
      ray_symbol[pick] += ray_step[pick];
      ray_count[pick]--;
    end

    ordered = 1;
    in_range = 1;
    unique_symbols = 1;
    exact = 1;
    for (int child = 0; child < distances.size(); child++) begin
      if (child > 0 && distances[child] < distances[child-1]) ordered = 0;
      if (bits == 0 && symbols[child] != 0) in_range = 0;
      if (bits != 0 && (symbols[child] % 2 == 0 || symbols[child] > top || symbols[child] < -top)) in_range = 0;
      for (int other = 0; other < child; other++) if (symbols[other] == symbols[child]) unique_symbols = 0;
      if (distances[child] != direct_distance(parent_distance, b, r, symbols[child])) exact = 0;
    end
    tally(ordered, "expansion decreases", tone, parent);
    tally(in_range, "child outside the constellation", tone, parent);
    tally(unique_symbols, "child repeated", tone, parent);
    tally(exact, "child distance differs from the direct metric", tone, parent);

    expected_length = (size <= K) ? size : K;
    tally(bits == 0 ? distances.size() == 1 : (size <= K ? distances.size() == size : distances.size() >= K),
          "list length", tone, parent);

    // the first children are the closest points of the constellation
    for (int index = 0; index < size; index++) begin
      points.push_back(direct_distance(parent_distance, b, r, bits == 0 ? 0 : 2 * index - top));
    end
    points.sort();
    closest = distances.size() >= expected_length;
    for (int child = 0; child < expected_length && closest; child++) begin
      if (distances[child] != points[child]) closest = 0;
    end
    tally(closest, "first children are not the closest points", tone, parent);
  endfunction

  task automatic check_tone(int tone);
    tally(out_r2x8 == PD_W'(tones[tone][TAIL_BASE]), "8R^2", tone, -1);
    tally(out_overflow == tones[tone][TAIL_BASE+1][0], "overflow", tone, -1);
    for (int parent = 0; parent < K; parent++) begin
      survivor_t source;
      bit path_ok;
      source = parent_of(tone, parent);
      tally(out_lists[parent].valid == source.valid, "list valid", tone, parent);
      path_ok = 1;
      for (int level = 0; level < N_LEVEL; level++) begin
        if (out_paths[parent][level] !== ((level < LEVEL) ? source.path[level] : '0)) path_ok = 0;
      end
      tally(path_ok, "path", tone, parent);
      if (source.valid) begin
        tally(out_lists[parent].valid, "list marked invalid", tone, parent);
        check_fields(tone, parent, EXPECT_BASE + parent * EXPECT_TOKENS + 1, 1, "spec");
        // without the bound on |e0| only the fields a child can reach must agree
        check_fields(tone, parent, EXPECT_BASE + parent * EXPECT_TOKENS + 1 + LIST_TOKENS, 0, "unbounded");
        check_expansion(tone, parent);
      end
    end
  endtask

  task automatic present(int tone);
    dut_row <= row_from_tokens(tones[tone], 0);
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
