module tb_stream_bench
  import tb_util_pkg::*;
#(
    parameter int           IN_W            = 1,
    parameter int           OUT_W           = 1,
    parameter int           DEPTH           = 1,
    parameter int           MAX_ITEMS       = 16384,
    parameter string        NAME            = "stream",
    parameter string        ITEM            = "item",
    parameter string        INPUT_FILE      = "inputs.hex",
    parameter logic  [31:0] SEED            = 32'h1,
    parameter int           FULL_RATE_ITEMS = 0,
    parameter int           WATCHDOG_CYCLES = 200000
) (
    output logic             clk,
    output logic             rst_n,
    output logic             freeze,
    output logic             valid,
    output logic [ IN_W-1:0] stimulus,
    input  logic             out_valid,
    input  logic [OUT_W-1:0] result
);

  logic  [ IN_W-1:0] inputs              [MAX_ITEMS];
  logic  [OUT_W-1:0] expected            [MAX_ITEMS];
  int                item_count;
  int                full_rate_end;
  string             vecdir;

  int                passed = 0;
  int                failed = 0;
  int                next_item = 0;
  int                cycle = 0;
  bit                output_fresh = 1'b0;

  // inputs are known before the first edge
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    freeze = 1'b0;
    valid = 1'b0;
  end

  always #5 clk = ~clk;

  xorshift_random random = new(SEED);
  stage_line #(DEPTH) stages = new();

  // the model stage line moves exactly when the design's should
  task automatic advance_model();
    output_fresh = rst_n && !freeze;
    if (!rst_n) begin
      stages.flush();
    end else if (!freeze) begin
      stages.shift(valid, next_item);
      if (valid) next_item++;
    end
  endtask

  task automatic check_output();
    if (out_valid !== stages.last_valid()) begin
      $error("cycle %0d: o_valid %b, expected %b", cycle, out_valid, stages.last_valid());
      failed++;
    end else if (out_valid) begin
      // a frozen output is checked again but counted once
      if (result === expected[stages.last_index()]) begin
        if (output_fresh) passed++;
      end else begin
        $error("%s %0d: mismatch\n  got  %h\n  want %h", ITEM, stages.last_index(), result,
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
    valid = !reset && next_item < item_count && random.percent(valid_chance);
    stimulus = valid ? inputs[next_item] : inputs[random.next()%item_count];
    @(posedge clk);
    advance_model();
    #1;
    check_output();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  initial begin
    vecdir = vector_dir();
    item_count = read_count(vecdir, MAX_ITEMS);
    $readmemh({vecdir, "/", INPUT_FILE}, inputs, 0, item_count - 1);
    $readmemh({vecdir, "/expect.hex"}, expected, 0, item_count - 1);

    // full rate up to FULL_RATE_ITEMS, or over the first quarter where it is 0
    full_rate_end = (FULL_RATE_ITEMS > 0) ? FULL_RATE_ITEMS : item_count / 4;

    // reset, then an item in the first cycle after it
    repeat (3) run_cycle(1'b1, 0, 0);
    run_cycle(1'b0, 100, 0);

    // full rate
    while (next_item < full_rate_end) run_cycle(1'b0, 100, 0);

    // random gaps and freezes
    while (next_item < item_count / 2) run_cycle(1'b0, 70, 25);

    // reset with items in flight, then traffic from the first cycle
    repeat (2) run_cycle(1'b1, 0, 0);
    while (next_item < 3 * item_count / 4) run_cycle(1'b0, 90, 10);

    // long freezes
    while (next_item < item_count) run_cycle(1'b0, 60, 60);

    // drain
    repeat (DEPTH + 4) run_cycle(1'b0, 0, 0);

    if (!tones_accounted(passed, stages.discarded, item_count)) failed++;
    finish_run(passed, failed, NAME);
  end

endmodule
