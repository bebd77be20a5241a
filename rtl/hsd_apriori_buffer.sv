module hsd_apriori_buffer
  import hsd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_write,
    input  logic [ AP_SLOT_W-1:0] i_write_slot,
    input  logic [AP_TDATA_W-1:0] i_write_data,
    input  logic                  i_read,
    input  logic [ AP_SLOT_W-1:0] i_read_slot,
    output logic [AP_TDATA_W-1:0] o_read_data
);

  hsd_ram_1r1w #(
      .DEPTH(AP_SLOTS),
      .WIDTH(AP_TDATA_W)
  ) u_ram (
      .i_clk          (i_clk),
      .i_write        (i_write),
      .i_write_address(i_write_slot),
      .i_write_data   (i_write_data),
      .i_read         (i_read),
      .i_read_address (i_read_slot),
      .o_read_data    (o_read_data)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_write |-> !$isunknown({i_write_slot, i_write_data}))
  else $error("hsd_apriori_buffer: write of slot %0d with unknown slot or data", i_write_slot);

  assert property (i_read |-> !$isunknown(i_read_slot))
  else $error("hsd_apriori_buffer: read with an unknown slot");

  assert property (i_write && i_read |-> i_write_slot != i_read_slot)
  else $error("hsd_apriori_buffer: slot %0d read and written in one cycle", i_read_slot);

  // tones are written in slot order, one slot after the other
  logic [AP_SLOT_W-1:0] next_slot_r;

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      next_slot_r <= i_write_slot + 1'b1;
    end
  end

  // a reset restarts the count at slot 0
  assert property (i_write && !$isunknown(next_slot_r) |-> i_write_slot == next_slot_r || i_write_slot == '0)
  else $error("hsd_apriori_buffer: slot %0d written out of order, %0d expected", i_write_slot, next_slot_r);
`endif

endmodule
