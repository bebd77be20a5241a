module hsd_sqr_delay #(
    parameter int WIDTH  = 1,
    parameter int DEPTH  = 1,
    parameter int COPIES = 1
) (
    input  logic                         i_clk,
    input  logic [ WIDTH-1:0]            i_data,
    output logic [COPIES-1:0][WIDTH-1:0] o_data
);

  if (COPIES > 1 && DEPTH == 0) begin : g_copies_check
    $error("register copies need a delay of at least one cycle");
  end

  if (DEPTH == 0) begin : g_wire
    assign o_data = i_data;
  end else if (COPIES == 1) begin : g_pipe
    logic [WIDTH-1:0] stage_r[DEPTH];

    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_data;
      for (int i = 1; i < DEPTH; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end

    assign o_data = stage_r[DEPTH-1];
  end else begin : g_copies
    logic [WIDTH-1:0] last;

    if (DEPTH == 1) begin : g_direct
      assign last = i_data;
    end else begin : g_front
      logic [WIDTH-1:0] stage_r[DEPTH-1];

      always_ff @(posedge i_clk) begin
        stage_r[0] <= i_data;
        for (int i = 1; i < DEPTH - 1; i++) begin
          stage_r[i] <= stage_r[i-1];
        end
      end

      assign last = stage_r[DEPTH-2];
    end

    // Each copy drives its own group of loads. Synthesis must not merge the
    // copies, because one register would then drive them all.
    (* dont_touch = "true" *) logic [COPIES-1:0][WIDTH-1:0] copy_r;

    always_ff @(posedge i_clk) begin
      for (int copy = 0; copy < COPIES; copy++) copy_r[copy] <= last;
    end

    assign o_data = copy_r;
  end

`ifndef SYNTHESIS
  if (DEPTH > 0) begin : g_delay_check
    logic input_known;

    assign input_known = !$isunknown(i_data);

    function automatic logic copies_match(input logic [COPIES-1:0][WIDTH-1:0] data, input logic [WIDTH-1:0] expected);
      for (int copy = 0; copy < COPIES; copy++) begin
        if (data[copy] != expected) return 1'b0;
      end
      return 1'b1;
    endfunction

    /* verilator lint_off TICKCOUNT */
    property p_delay_exact;
      @(posedge i_clk) input_known |-> ##DEPTH copies_match(
          o_data, $past(i_data, DEPTH)
      );
    endproperty
    /* verilator lint_on TICKCOUNT */
    a_delay_exact :
    assert property (p_delay_exact);
  end
`endif

endmodule
