module hsd_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 39
) (
    input  logic                     i_clk,
    input  logic                     i_enable,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_address,
    input  logic [        WIDTH-1:0] i_write_data,
    output logic [        WIDTH-1:0] o_read_data
);

  // macro choice, 2048x39 for deep arrays and 256x32 otherwise
  localparam bit DEEP = DEPTH > 256;
  localparam int TILE_DEPTH = DEEP ? 2048 : 256;
  localparam int TILE_WIDTH = DEEP ? 39 : 32;
  localparam int TILE_ADDRESS_W = $clog2(TILE_DEPTH);
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int WIDTH_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int DEPTH_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int PADDED_W = WIDTH_TILES * TILE_WIDTH;
  localparam int SELECT_W = DEPTH_TILES > 1 ? $clog2(DEPTH_TILES) : 1;

  logic [      PADDED_W-1:0]               write_padded;
  logic [TILE_ADDRESS_W-1:0]               tile_address;
  logic [      SELECT_W-1:0]               select;
  logic [   DEPTH_TILES-1:0][PADDED_W-1:0] tile_read;

  assign write_padded = PADDED_W'(i_write_data);

  // address split
  if (ADDRESS_W > TILE_ADDRESS_W) begin : g_split
    assign tile_address = i_address[TILE_ADDRESS_W-1:0];
    assign select = i_address[ADDRESS_W-1:TILE_ADDRESS_W];
  end else begin : g_single
    assign tile_address = TILE_ADDRESS_W'(i_address);
    assign select = '0;
  end

  for (genvar row = 0; row < DEPTH_TILES; row++) begin : g_row
    logic row_enable;
    assign row_enable = i_enable && (select == SELECT_W'(row));

    for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
      if (DEEP) begin : g_deep
        fakeram7_2048x39 u_macro (
            .rd_out (tile_read[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .addr_in(tile_address),
            .we_in  (i_write),
            .wd_in  (write_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .clk    (i_clk),
            .ce_in  (row_enable)
        );
      end else begin : g_shallow
        fakeram7_256x32 u_macro (
            .rd_out (tile_read[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .addr_in(tile_address),
            .we_in  (i_write),
            .wd_in  (write_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .clk    (i_clk),
            .ce_in  (row_enable)
        );
      end
    end
  end

  // output mux on the registered row of the last read
  if (DEPTH_TILES > 1) begin : g_mux
    logic [SELECT_W-1:0] select_r;

    always_ff @(posedge i_clk) begin
      if (i_enable && !i_write) begin
        select_r <= select;
      end
    end

    assign o_read_data = tile_read[select_r][WIDTH-1:0];
  end else begin : g_direct
    assign o_read_data = tile_read[0][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "hsd_ram_sp: DEPTH %0d WIDTH %0d out of range", DEPTH, WIDTH);
  end

  if (2 ** ADDRESS_W != DEPTH) begin : g_range_check
    assert property (@(posedge i_clk) i_enable |-> i_address < ADDRESS_W'(DEPTH))
    else $error("hsd_ram_sp: address %0d beyond depth %0d", i_address, DEPTH);
  end
`endif

endmodule
