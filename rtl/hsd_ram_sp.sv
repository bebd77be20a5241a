module hsd_ram_sp #(
    parameter int DEPTH  = 2048,
    parameter int WIDTH  = 39,
    parameter int GROUPS = 1
) (
    input  logic                                 i_clk,
    input  logic [GROUPS-1:0]                    i_enable,
    input  logic [GROUPS-1:0]                    i_write,
    input  logic [GROUPS-1:0][$clog2(DEPTH)-1:0] i_address,
    input  logic [ WIDTH-1:0]                    i_write_data,
    output logic [ WIDTH-1:0]                    o_read_data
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

  logic [   PADDED_W-1:0]                     write_padded;
  logic [     GROUPS-1:0][TILE_ADDRESS_W-1:0] tile_address;
  logic [     GROUPS-1:0][      SELECT_W-1:0] select;
  logic [DEPTH_TILES-1:0][      PADDED_W-1:0] tile_read;

  assign write_padded = PADDED_W'(i_write_data);

  // address split
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    if (ADDRESS_W > TILE_ADDRESS_W) begin : g_split
      assign tile_address[group] = i_address[group][TILE_ADDRESS_W-1:0];
      assign select[group] = i_address[group][ADDRESS_W-1:TILE_ADDRESS_W];
    end else begin : g_single
      assign tile_address[group] = TILE_ADDRESS_W'(i_address[group]);
      assign select[group] = '0;
    end
  end

  // each group takes a run of adjacent columns, the runs differ in length by one at most
  for (genvar row = 0; row < DEPTH_TILES; row++) begin : g_row
    for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
      localparam int GROUP = column * GROUPS / WIDTH_TILES;

      logic row_enable;
      assign row_enable = i_enable[GROUP] && (select[GROUP] == SELECT_W'(row));

      if (DEEP) begin : g_deep
        fakeram7_2048x39 u_macro (
            .rd_out (tile_read[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .addr_in(tile_address[GROUP]),
            .we_in  (i_write[GROUP]),
            .wd_in  (write_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .clk    (i_clk),
            .ce_in  (row_enable)
        );
      end else begin : g_shallow
        fakeram7_256x32 u_macro (
            .rd_out (tile_read[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .addr_in(tile_address[GROUP]),
            .we_in  (i_write[GROUP]),
            .wd_in  (write_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .clk    (i_clk),
            .ce_in  (row_enable)
        );
      end
    end
  end

  // output mux on the registered row of the last read, every group reads the same row
  if (DEPTH_TILES > 1) begin : g_mux
    logic [SELECT_W-1:0] select_r;

    always_ff @(posedge i_clk) begin
      if (i_enable[0] && !i_write[0]) begin
        select_r <= select[0];
      end
    end

    assign o_read_data = tile_read[select_r][WIDTH-1:0];
  end else begin : g_direct
    assign o_read_data = tile_read[0][WIDTH-1:0];
  end

  if (GROUPS < 1 || GROUPS > WIDTH_TILES) begin : g_group_check
    $error("hsd_ram_sp: %0d control groups for %0d macro columns", GROUPS, WIDTH_TILES);
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "hsd_ram_sp: DEPTH %0d WIDTH %0d out of range", DEPTH, WIDTH);
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group_checks
    if (2 ** ADDRESS_W != DEPTH) begin : g_range_check
      assert property (@(posedge i_clk) i_enable[group] |-> i_address[group] < ADDRESS_W'(DEPTH))
      else $error("hsd_ram_sp: address %0d beyond depth %0d", i_address[group], DEPTH);
    end
  end
`endif

endmodule
