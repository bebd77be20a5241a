module hsd_regs_counters #(
    parameter int COUNTERS = 9,
    parameter int COUNT_W  = 32,
    parameter int STEP_MAX = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic [COUNTERS-1:0][$clog2(STEP_MAX+1)-1:0] i_step,
    input  logic [COUNTERS-1:0]                         i_restart,
    output logic [COUNTERS-1:0][           COUNT_W-1:0] o_count,
    output logic [COUNTERS-1:0][           COUNT_W-1:0] o_last
);

  localparam int STEP_W = $clog2(STEP_MAX + 1);

  logic [COUNTERS-1:0][COUNT_W-1:0] count_nxt;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_r;
  logic [COUNTERS-1:0][COUNT_W-1:0] last_nxt;
  logic [COUNTERS-1:0][COUNT_W-1:0] last_r;

  // every step is summed ahead, so a late event only selects
  always_comb begin
    logic [STEP_MAX:0][COUNT_W-1:0] candidate;
    logic [COUNT_W:0] sum;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      candidate[0] = count_r[counter];
      for (int step = 1; step <= STEP_MAX; step++) begin
        sum = {1'b0, count_r[counter]} + (COUNT_W + 1)'(step);
        candidate[step] = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
      count_nxt[counter] = candidate[0];
      for (int step = 1; step <= STEP_MAX; step++) begin
        if (i_step[counter] == STEP_W'(step)) count_nxt[counter] = candidate[step];
      end
      last_nxt[counter] = last_r[counter];
      if (i_restart[counter]) begin
        count_nxt[counter] = COUNT_W'(i_step[counter]);
        last_nxt[counter]  = count_r[counter];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      last_r  <= '0;
    end else begin
      count_r <= count_nxt;
      last_r  <= last_nxt;
    end
  end

  assign o_count = count_r;
  assign o_last  = last_r;

`ifndef SYNTHESIS
  initial begin
    assert (COUNT_W > STEP_W)
    else $fatal(1, "counter narrower than its step");
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_check
    property p_step_range;
      @(posedge i_clk) disable iff (!i_rst_n) i_step[counter] <= STEP_W'(STEP_MAX);
    endproperty
    a_step_range :
    assert property (p_step_range);

    property p_monotone;
      @(posedge i_clk) disable iff (!i_rst_n) !i_restart[counter] |=> o_count[counter] >= $past(
          o_count[counter]
      );
    endproperty
    a_monotone :
    assert property (p_monotone);

    property p_restart_copies;
      @(posedge i_clk) disable iff (!i_rst_n) i_restart[counter] |=> o_last[counter] == $past(
          o_count[counter]
      );
    endproperty
    a_restart_copies :
    assert property (p_restart_copies);
  end
`endif

endmodule
