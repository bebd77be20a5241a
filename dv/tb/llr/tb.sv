module tb;
  import hsd_pkg::*;

  typedef struct packed {
    survivor_t [K_BEST-1:0] survivors;
    llr_side_t              side;
    logic                   tree_overflow;
  } llr_input_t;

  logic       clk;
  logic       rst_n;
  logic       freeze;
  logic       valid;
  llr_input_t stimulus;
  logic       out_valid;
  llr_beat_t  beat;

  tb_stream_bench #(
      .IN_W      ($bits(llr_input_t)),
      .OUT_W     ($bits(llr_beat_t)),
      .DEPTH     (LLR_DEPTH),
      .NAME      ("llr"),
      .ITEM      ("case"),
      .INPUT_FILE("inputs.hex"),
      .SEED      (32'h6b8b4567)
  ) bench (
      .clk      (clk),
      .rst_n    (rst_n),
      .freeze   (freeze),
      .valid    (valid),
      .stimulus (stimulus),
      .out_valid(out_valid),
      .result   (beat)
  );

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

endmodule
