module hsd_sqr_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  if (DEPTH == 0) begin : g_wire
    assign o_data = i_data;
  end else begin : g_pipe
    logic [WIDTH-1:0] stage_r[DEPTH];

    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_data;
      for (int i = 1; i < DEPTH; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end

    assign o_data = stage_r[DEPTH-1];
  end

`ifndef SYNTHESIS
  if (DEPTH > 0) begin : g_delay_check
    logic input_known;

    assign input_known = !$isunknown(i_data);

    /* verilator lint_off TICKCOUNT */
    property p_delay_exact;
      @(posedge i_clk) input_known |-> ##DEPTH o_data == $past(
          i_data, DEPTH
      );
    endproperty
    /* verilator lint_on TICKCOUNT */
    a_delay_exact :
    assert property (p_delay_exact);
  end
`endif

endmodule
