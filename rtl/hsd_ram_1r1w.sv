module hsd_ram_1r1w #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 384
) (
    input  logic                     i_clk,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_write_address,
    input  logic [        WIDTH-1:0] i_write_data,
    input  logic                     i_read,
    input  logic [$clog2(DEPTH)-1:0] i_read_address,
    output logic [        WIDTH-1:0] o_read_data
);

  // fakeregfile_128x64 tiles, rows select on the high address bits
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDRESS_W = $clog2(TILE_DEPTH);
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int WIDTH_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int DEPTH_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int PADDED_W = WIDTH_TILES * TILE_WIDTH;
  localparam int SELECT_W = DEPTH_TILES > 1 ? $clog2(DEPTH_TILES) : 1;

  logic [      PADDED_W-1:0]               write_padded;
  logic [TILE_ADDRESS_W-1:0]               write_tile_address;
  logic [TILE_ADDRESS_W-1:0]               read_tile_address;
  logic [      SELECT_W-1:0]               write_select;
  logic [      SELECT_W-1:0]               read_select;
  logic [   DEPTH_TILES-1:0][PADDED_W-1:0] tile_read;

  assign write_padded = PADDED_W'(i_write_data);

  if (ADDRESS_W > TILE_ADDRESS_W) begin : g_split
    assign write_tile_address = i_write_address[TILE_ADDRESS_W-1:0];
    assign read_tile_address = i_read_address[TILE_ADDRESS_W-1:0];
    assign write_select = i_write_address[ADDRESS_W-1:TILE_ADDRESS_W];
    assign read_select = i_read_address[ADDRESS_W-1:TILE_ADDRESS_W];
  end else begin : g_single
    assign write_tile_address = TILE_ADDRESS_W'(i_write_address);
    assign read_tile_address = TILE_ADDRESS_W'(i_read_address);
    assign write_select = '0;
    assign read_select = '0;
  end

  for (genvar row = 0; row < DEPTH_TILES; row++) begin : g_row
    logic row_write;
    logic row_read;

    assign row_write = i_write && write_select == SELECT_W'(row);
    assign row_read  = i_read && read_select == SELECT_W'(row);

    for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (row_read),
          .wen_in   (row_write),
          .raddr_in (read_tile_address),
          .waddr_in (write_tile_address),
          .wdata_in (write_padded[column*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}}),
          .rdata_out(tile_read[row][column*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // output mux on the registered row of the last read
  if (DEPTH_TILES > 1) begin : g_mux
    logic [SELECT_W-1:0] read_select_r;

    always_ff @(posedge i_clk) begin
      if (i_read) begin
        read_select_r <= read_select;
      end
    end

    assign o_read_data = tile_read[read_select_r][WIDTH-1:0];
  end else begin : g_direct
    assign o_read_data = tile_read[0][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "hsd_ram_1r1w: DEPTH %0d WIDTH %0d out of range", DEPTH, WIDTH);
  end

  if (2 ** ADDRESS_W != DEPTH) begin : g_range_check
    assert property (@(posedge i_clk) i_write |-> i_write_address < ADDRESS_W'(DEPTH))
    else $error("hsd_ram_1r1w: write address %0d beyond depth %0d", i_write_address, DEPTH);

    assert property (@(posedge i_clk) i_read |-> i_read_address < ADDRESS_W'(DEPTH))
    else $error("hsd_ram_1r1w: read address %0d beyond depth %0d", i_read_address, DEPTH);
  end

  // the macro gives no defined data for a read of the word written in the same cycle
  assert property (@(posedge i_clk) i_write && i_read |-> i_write_address != i_read_address)
  else $error("hsd_ram_1r1w: read and write of address %0d in one cycle", i_read_address);
`endif

endmodule
