module tb;
  import hsd_pkg::*;
  import tb_util_pkg::*;

  localparam int JOB_W = $bits(tone_job_t);
  localparam int RESULT_W = N_LEVEL * $bits(level_row_t) + $bits(llr_side_t);
  localparam int MAX_JOBS = 16384;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                      clk;
  logic                      rst_n;
  logic                      freeze;
  logic                      valid;
  tone_job_t                 job;
  logic                      out_valid;
  level_row_t [ N_LEVEL-1:0] rows;
  llr_side_t                 side;

  logic       [   JOB_W-1:0] jobs                [MAX_JOBS];
  logic       [RESULT_W-1:0] expected            [MAX_JOBS];
  int                        job_count;
  string                     vecdir;

  int                        passed = 0;
  int                        failed = 0;
  int                        next_job = 0;
  int                        cycle = 0;
  bit                        output_fresh = 1'b0;

  hsd_rotate dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_freeze(freeze),
      .i_valid (valid),
      .i_job   (job),
      .o_valid (out_valid),
      .o_rows  (rows),
      .o_side  (side)
  );

  // inputs are known before the first edge
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    freeze = 1'b0;
    valid = 1'b0;
  end

  always #5 clk = ~clk;

  xorshift_random random = new(32'h2545f491);
  stage_line #(ROTATE_DEPTH) stages = new();

  // the model stage line moves exactly when the design's should
  task automatic advance_model();
    output_fresh = rst_n && !freeze;
    if (!rst_n) begin
      stages.flush();
    end else if (!freeze) begin
      stages.shift(valid, next_job);
      if (valid) next_job++;
    end
  endtask

  task automatic check_output();
    logic [RESULT_W-1:0] actual;
    actual = {rows, side};
    if (out_valid !== stages.last_valid()) begin
      $error("cycle %0d: o_valid %b, expected %b", cycle, out_valid, stages.last_valid());
      failed++;
    end else if (out_valid) begin
      // a frozen output is checked again but counted once
      if (actual === expected[stages.last_index()]) begin
        if (output_fresh) passed++;
      end else begin
        $error("job %0d: result mismatch\n  got  %h\n  want %h", stages.last_index(), actual,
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
    valid = !reset && next_job < job_count && random.percent(valid_chance);
    job = valid ? tone_job_t'(jobs[next_job]) : tone_job_t'(jobs[random.next()%job_count]);
    @(posedge clk);
    advance_model();
    #1;
    check_output();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  initial begin
    vecdir = vector_dir();
    job_count = read_count(vecdir, MAX_JOBS);
    $readmemh({vecdir, "/jobs.hex"}, jobs, 0, job_count - 1);
    $readmemh({vecdir, "/expect.hex"}, expected, 0, job_count - 1);

    // reset, then a tone in the first cycle after it
    repeat (3) run_cycle(1'b1, 0, 0);
    run_cycle(1'b0, 100, 0);

    // full rate over the angle sweep
    while (next_job < 4096) run_cycle(1'b0, 100, 0);

    // random gaps and freezes
    while (next_job < job_count / 2) run_cycle(1'b0, 70, 25);

    // reset with tones in flight, then traffic from the first cycle
    repeat (2) run_cycle(1'b1, 0, 0);
    while (next_job < 3 * job_count / 4) run_cycle(1'b0, 90, 10);

    // long freezes
    while (next_job < job_count) run_cycle(1'b0, 60, 60);

    // drain
    repeat (ROTATE_DEPTH + 4) run_cycle(1'b0, 0, 0);

    if (!tones_accounted(passed, stages.discarded, job_count)) failed++;
    finish_run(passed, failed, "rotate");
  end

endmodule
