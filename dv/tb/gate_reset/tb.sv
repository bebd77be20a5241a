module tb;
  import hsd_pkg::*;

  localparam realtime HALF_PERIOD = 0.938ns;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 32;

  logic clk = 0;
  logic rst_n;

  logic ch_tready;
  logic data_tready;
  logic ap_tready;
  logic llr_tvalid;
  logic [LLR_TDATA_W-1:0] llr_tdata;
  logic [LLR_TKEEP_W-1:0] llr_tkeep;
  logic [LLR_TUSER_W-1:0] llr_tuser;
  logic llr_tlast;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int passed = 0;
  int failed = 0;

  always #(HALF_PERIOD) clk = !clk;

  // every input idle and known, the state left at x
  hsd_top dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ch_tvalid(1'b0),
      .o_ch_tready(ch_tready),
      .i_ch_tdata('0),
      .i_ch_tuser('0),
      .i_ch_tlast(1'b0),
      .i_data_tvalid(1'b0),
      .o_data_tready(data_tready),
      .i_data_tdata('0),
      .i_data_tuser('0),
      .i_data_tlast(1'b0),
      .i_ap_tvalid(1'b0),
      .o_ap_tready(ap_tready),
      .i_ap_tdata('0),
      .i_ap_tkeep('0),
      .i_ap_tuser('0),
      .i_ap_tlast(1'b0),
      .o_llr_tvalid(llr_tvalid),
      .i_llr_tready(1'b1),
      .o_llr_tdata(llr_tdata),
      .o_llr_tkeep(llr_tkeep),
      .o_llr_tuser(llr_tuser),
      .o_llr_tlast(llr_tlast),
      .i_psel(1'b0),
      .i_penable(1'b0),
      .i_pwrite(1'b0),
      .i_paddr('0),
      .i_pwdata('0),
      .i_pstrb('0),
      .i_pprot('0),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq)
  );

  task automatic check_known(input string name, input int cycle, input logic value);
    if (!$isunknown(value)) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d after reset: %s is %b", cycle, name, value);
    end
  endtask

  task automatic check_low(input string name, input int cycle, input logic value);
    if (value === 1'b0) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d after reset: %s is %b, expected 0", cycle, name, value);
    end
  endtask

  initial begin
    rst_n = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1;

    // idle inputs: nothing is offered, so no beat or response may be asserted
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("o_ch_tready", cycle, ch_tready);
      check_known("o_data_tready", cycle, data_tready);
      check_known("o_ap_tready", cycle, ap_tready);
      check_known("o_pready", cycle, pready);
      check_known("o_pslverr", cycle, pslverr);
      check_known("o_llr_tlast", cycle, llr_tlast);
      check_low("o_llr_tvalid", cycle, llr_tvalid);
      check_low("o_irq", cycle, irq);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "control outputs unknown after reset");
    $finish;
  end
endmodule
