module tb;
  import hsd_pkg::*;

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

  logic       [INPUT_W-1:0] inputs                      [MAX_CASES];
  logic       [ BEAT_W-1:0] expected                    [MAX_CASES];
  int                       case_count;
  string                    vecdir;

  // expected occupancy of each stage
  bit                       model_valid                 [LLR_DEPTH];
  int                       model_index                 [LLR_DEPTH];

  int                       passed = 0;
  int                       failed = 0;
  int                       next_case = 0;
  int                       cycle = 0;
  int                       discarded = 0;
  bit                       output_fresh = 1'b0;
  logic       [       31:0] random_state = 32'h6b8b4567;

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

  function automatic logic [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit percent(int chance);
    return (next_random() % 100) < chance;
  endfunction

  // the model stage line moves exactly when the design's should
  task automatic advance_model();
    output_fresh = rst_n && !freeze;
    if (!rst_n) begin
      // the last stage was presented, and checked, before the reset
      for (int s = 0; s < LLR_DEPTH; s++) begin
        if (model_valid[s] && s < LLR_DEPTH - 1) discarded++;
        model_valid[s] = 1'b0;
      end
    end else if (!freeze) begin
      for (int s = LLR_DEPTH - 1; s > 0; s--) begin
        model_valid[s] = model_valid[s-1];
        model_index[s] = model_index[s-1];
      end
      model_valid[0] = valid;
      model_index[0] = next_case;
      if (valid) next_case++;
    end
  endtask

  task automatic check_output();
    if (out_valid !== model_valid[LLR_DEPTH-1]) begin
      $error("cycle %0d: o_valid %b, expected %b", cycle, out_valid, model_valid[LLR_DEPTH-1]);
      failed++;
    end else if (out_valid) begin
      // a frozen output is checked again but counted once
      if (beat === expected[model_index[LLR_DEPTH-1]]) begin
        if (output_fresh) passed++;
      end else begin
        $error("case %0d: beat mismatch\n  got  %h\n  want %h", model_index[LLR_DEPTH-1], beat,
               expected[model_index[LLR_DEPTH-1]]);
        failed++;
      end
    end
  endtask

  // one cycle: drive after the falling edge, check after the rising edge
  task automatic run_cycle(input bit reset, input int valid_chance, input int freeze_chance);
    @(negedge clk);
    rst_n = !reset;
    freeze = !reset && percent(freeze_chance);
    valid = !reset && next_case < case_count && percent(valid_chance);
    stimulus = valid ? llr_input_t'(inputs[next_case]) : llr_input_t'(inputs[next_random()%case_count]);
    @(posedge clk);
    advance_model();
    #1;
    check_output();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  initial begin
    if (!$value$plusargs("vecdir=%s", vecdir)) $fatal(1, "+vecdir=DIR is required");
    begin
      int count_file;
      count_file = $fopen({vecdir, "/count.txt"}, "r");
      if (count_file == 0) $fatal(1, "cannot open %s/count.txt", vecdir);
      if ($fscanf(count_file, "%d", case_count) != 1) $fatal(1, "bad count.txt");
      $fclose(count_file);
    end
    if (case_count < 1 || case_count > MAX_CASES) $fatal(1, "case count %0d out of range", case_count);
    $readmemh({vecdir, "/inputs.hex"}, inputs, 0, case_count - 1);
    $readmemh({vecdir, "/expect.hex"}, expected, 0, case_count - 1);
    for (int s = 0; s < LLR_DEPTH; s++) model_valid[s] = 1'b0;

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

    if (passed + discarded != case_count) begin
      $error("%0d cases sent, %0d checked, %0d discarded by reset", case_count, passed + failed, discarded);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "llr test failed");
    $finish;
  end

endmodule
