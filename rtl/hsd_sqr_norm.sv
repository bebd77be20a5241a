module hsd_sqr_norm
  import hsd_pkg::SAMPLE_W;
  import hsd_pkg::NV_W;
  import hsd_sqr_pkg::*;
#(
    parameter int N_RX     = hsd_pkg::N_RX,
    parameter int N_STREAM = hsd_pkg::N_STREAM
) (
    input  logic                                                 i_clk,
    input  logic [    N_RX-1:0][N_STREAM-1:0][1:0][SAMPLE_W-1:0] i_h,
    input  logic [    NV_W-1:0]                                  i_nv_eff,
    output logic [N_STREAM-1:0][  NORM_W-1:0]                    o_norm
);

  localparam int TERMS = 2 * N_RX;
  localparam int TREE_DEPTH = $clog2(TERMS);
  localparam int SQUARE_W = 2 * SAMPLE_W;

  logic [NV_W-1:0] nv_late;

  hsd_sqr_delay #(
      .WIDTH(NV_W),
      .DEPTH(TREE_DEPTH + 1)
  ) u_nv_delay (
      .i_clk (i_clk),
      .i_data(i_nv_eff),
      .o_data(nv_late)
  );

  for (genvar col = 0; col < N_STREAM; col++) begin : g_col
    logic [NORM_W-1:0] sum_r  [1:2*TERMS-1];
    logic [NORM_W-1:0] norm_r;

    // squares of every part
    for (genvar row = 0; row < N_RX; row++) begin : g_square
      for (genvar part = 0; part < 2; part++) begin : g_part
        logic [SQUARE_W-1:0] square;

        assign square = $signed(i_h[row][col][part]) * $signed(i_h[row][col][part]);

        always_ff @(posedge i_clk) begin
          sum_r[TERMS+2*row+part] <= NORM_W'(square);
        end
      end
    end

    // adder tree, one level per cycle
    for (genvar node = 1; node < TERMS; node++) begin : g_node
      always_ff @(posedge i_clk) begin
        sum_r[node] <= sum_r[2*node] + sum_r[2*node+1];
      end
    end

    // 256 |h|^2 + 4096 nv_eff
    always_ff @(posedge i_clk) begin
      norm_r <= (sum_r[1] << 8) + (NORM_W'(nv_late) << NV_SQUARE_SHIFT);
    end

    assign o_norm[col] = norm_r;
  end

`ifndef SYNTHESIS
  localparam int CHECK_DEPTH = norm_depth(N_RX);

  // 256 |h|^2 + 4096 nv_eff of every column, summed directly
  function automatic logic norms_exact(input logic [N_RX-1:0][N_STREAM-1:0][1:0][SAMPLE_W-1:0] h,
                                       input logic [NV_W-1:0] nv_eff, input logic [N_STREAM-1:0][NORM_W-1:0] norm);
    longint sum;
    for (int col = 0; col < N_STREAM; col++) begin
      sum = longint'(nv_eff) * 4096;
      for (int row = 0; row < N_RX; row++) begin
        for (int part = 0; part < 2; part++) begin
          sum += 256 * longint'($signed(h[row][col][part])) * longint'($signed(h[row][col][part]));
        end
      end
      if (longint'(norm[col]) != sum) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic input_known;

  assign input_known = !$isunknown({i_h, i_nv_eff});

  property p_norm_exact;
    @(posedge i_clk) input_known |-> ##CHECK_DEPTH norms_exact(
        $past(i_h, CHECK_DEPTH), $past(i_nv_eff, CHECK_DEPTH), o_norm
    );
  endproperty
  a_norm_exact :
  assert property (p_norm_exact);
`endif

endmodule
