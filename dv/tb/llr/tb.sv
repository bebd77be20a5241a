module tb;
  import hsd_pkg::*;

  typedef struct packed {
    survivor_t [K_BEST-1:0] survivors;
    llr_side_t              side;
    logic                   tree_overflow;
    logic [AP_TDATA_W-1:0]  apriori;
  } llr_input_t;

  logic                        clk;
  logic                        rst_n;
  logic                        freeze;
  logic                        valid;
  llr_input_t                  stimulus;
  logic                        out_valid;
  llr_beat_t                   beat;
  logic                        ap_read;
  logic       [ AP_SLOT_W-1:0] ap_read_slot;
  logic       [AP_TDATA_W-1:0] ap_read_data;
  logic       [AP_TDATA_W-1:0] apriori_buffer[AP_SLOTS];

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

  // A priori buffer as the top level has it: a tone's bytes are written at
  // its slot when it is accepted, and a read gives the data in the next cycle
  // only. Without a read the output is noise, so a unit that relied on a held
  // output fails.
  function automatic logic [AP_TDATA_W-1:0] noise();
    logic [AP_TDATA_W-1:0] value;
`ifdef VERILATOR
    for (int word = 0; word < AP_TDATA_W / 32; word++) value[32*word+:32] = $urandom;
`else
    value = 'x;
`endif
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !freeze && valid) apriori_buffer[stimulus.side.ap_slot] <= stimulus.apriori;
    ap_read_data <= ap_read ? apriori_buffer[ap_read_slot] : noise();
  end

  hsd_llr dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_freeze       (freeze),
      .i_valid        (valid),
      .i_survivors    (stimulus.survivors),
      .i_side         (stimulus.side),
      .i_tree_overflow(stimulus.tree_overflow),
      .o_ap_read      (ap_read),
      .o_ap_read_slot (ap_read_slot),
      .i_ap_read_data (ap_read_data),
      .o_valid        (out_valid),
      .o_beat         (beat)
  );

endmodule
