module tb;
  import hsd_pkg::*;
  import tb_util_pkg::*;

  typedef struct packed {
    survivor_t [K_BEST-1:0] survivors;
    llr_side_t              side;
    logic                   tree_overflow;
  } llr_input_t;

  localparam int INPUT_W = $bits(llr_input_t);
  localparam int BEAT_W = $bits(llr_beat_t);
  localparam int MAX_CASES = 16384;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                     clk;
  logic                     rst_n;
  logic                     freeze;
  logic                     valid;
  llr_input_t               stimulus;
  logic                     out_valid;
  llr_beat_t                beat;

  logic       [INPUT_W-1:0] inputs              [MAX_CASES];
  logic       [ BEAT_W-1:0] expected            [MAX_CASES];
  int                       case_count;
  string                    vecdir;

  int                       passed = 0;
  int                       failed = 0;
  int                       next_case = 0;
  int                       cycle = 0;
  bit                       output_fresh = 1'b0;

  hsd_llr dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_freeze       (freeze),
      .i_valid        (valid),
      .i_survivors    (stimulus.survivors),
      .i_side         (stimulus.side),
      .i_tree_overflow(stimulus.tree_overflow),
      .o_valid        (out_valid),
      .o_beat         (beat)
  );

  // inputs are known before the first edge
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    freeze = 1'b0;
    valid = 1'b0;
  end

  always #5 clk = ~clk;

  xorshift_random random = new(32'h6b8b4567);
  stage_line #(LLR_DEPTH) stages = new();

  // the model stage line moves exactly when the design's should
  task automatic advance_model();
    output_fresh = rst_n && !freeze;
    if (!rst_n) begin
      stages.flush();
    end else if (!freeze) begin
      stages.shift(valid, next_case);
      if (valid) next_case++;
    end
  endtask

  task automatic check_output();
    if (out_valid !== stages.last_valid()) begin
      $error("cycle %0d: o_valid %b, expected %b", cycle, out_valid, stages.last_valid());
      failed++;
    end else if (out_valid) begin
      // a frozen output is checked again but counted once
      if (beat === expected[stages.last_index()]) begin
        if (output_fresh) passed++;
      end else begin
        $error("case %0d: beat mismatch\n  got  %h\n  want %h", stages.last_index(), beat,
               expected[stages.last_index()]);
        failed++;
      end
    end
  endtask

  // one cycle: drive after the falling edge, check after the rising edge
  task automatic run_cycle(input bit reset, input int valid_chance, input int freeze_chance);
    @(negedge clk);
    rst_n = !reset;
    freeze = !reset && random.percent(freeze_chance);
    valid = !reset && next_case < case_count && random.percent(valid_chance);
    stimulus = valid ? llr_input_t'(inputs[next_case]) : llr_input_t'(inputs[random.next()%case_count]);
    @(posedge clk);
    advance_model();
    #1;
    check_output();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  initial begin
    vecdir = vector_dir();
    case_count = read_count(vecdir, MAX_CASES);
    $readmemh({vecdir, "/inputs.hex"}, inputs, 0, case_count - 1);
    $readmemh({vecdir, "/expect.hex"}, expected, 0, case_count - 1);

    // reset, then a beat in the first cycle after it
    repeat (3) run_cycle(1'b1, 0, 0);
    run_cycle(1'b0, 100, 0);

    // full rate
    while (next_case < case_count / 4) run_cycle(1'b0, 100, 0);

    // random gaps and freezes
    while (next_case < case_count / 2) run_cycle(1'b0, 70, 25);

    // reset with beats in flight, then traffic from the first cycle
    repeat (2) run_cycle(1'b1, 0, 0);
    while (next_case < 3 * case_count / 4) run_cycle(1'b0, 90, 10);

    // long freezes
    while (next_case < case_count) run_cycle(1'b0, 60, 60);

    // drain
    repeat (LLR_DEPTH + 4) run_cycle(1'b0, 0, 0);

    if (!tones_accounted(passed, stages.discarded, case_count)) failed++;
    finish_run(passed, failed, "llr");
  end

endmodule
