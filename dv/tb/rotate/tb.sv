module tb;
  import hsd_pkg::*;

  localparam int RESULT_W = N_LEVEL * $bits(level_row_t) + $bits(llr_side_t);

  logic                      clk;
  logic                      rst_n;
  logic                      freeze;
  logic                      valid;
  tone_job_t                 job;
  logic                      out_valid;
  level_row_t [ N_LEVEL-1:0] rows;
  llr_side_t                 side;
  logic       [RESULT_W-1:0] result;

  assign result = {rows, side};

  // the first 4096 jobs sweep every angle at full rate
  tb_stream_bench #(
      .IN_W           ($bits(tone_job_t)),
      .OUT_W          (RESULT_W),
      .DEPTH          (ROTATE_DEPTH),
      .NAME           ("rotate"),
      .ITEM           ("job"),
      .INPUT_FILE     ("jobs.hex"),
      .SEED           (32'h2545f491),
      .FULL_RATE_ITEMS(4096)
  ) bench (
      .clk      (clk),
      .rst_n    (rst_n),
      .freeze   (freeze),
      .valid    (valid),
      .stimulus (job),
      .out_valid(out_valid),
      .result   (result)
  );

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

endmodule
