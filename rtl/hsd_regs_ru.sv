module hsd_regs_ru
  import hsd_pkg::*;
#(
    parameter int ENTRIES = RU_ENTRIES
) (
    input logic i_clk,
    // only used by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_active_copy,

    // host side, shadow copy
    input  logic                       i_host_enable,
    input  logic                       i_host_write,
    input  logic [$clog2(ENTRIES)-1:0] i_host_entry,
    input  logic                       i_host_high,
    input  logic [   RU_ENTRY_W/2-1:0] i_host_write_data,
    output logic [   RU_ENTRY_W/2-1:0] o_host_read_data,

    // ingress side, active copy
    input  logic                            i_read_enable,
    input  logic      [$clog2(ENTRIES)-1:0] i_read_address,
    output ru_entry_t                       o_read_data,
    output ru_entry_t [                1:0] o_head
);

  localparam int COPIES = 2;
  localparam int HALVES = 2;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int WORD_W = RU_ENTRY_W / 2;
  localparam int HEAD_ENTRIES = 2;

  logic      [    COPIES-1:0][      HALVES-1:0]                  ram_enable;
  logic      [    COPIES-1:0][      HALVES-1:0]                  ram_write;
  logic      [    COPIES-1:0][     ENTRY_W-1:0]                  ram_address;
  logic      [    COPIES-1:0][ RU_STORED_W-1:0]                  ram_read_data;
  ru_entry_t                                                     stored_write;
  logic      [RU_ENTRY_W-1:0]                                    host_register;
  logic                                                          read_copy_r;
  logic                                                          host_copy_r;
  logic                                                          host_high_r;
  logic      [    COPIES-1:0][HEAD_ENTRIES-1:0][RU_STORED_W-1:0] head;

  // each macro takes only the fields of its own word, so the word is offered at both positions
  assign stored_write = ru_entry_from_register({i_host_write_data, i_host_write_data});

  // the host only reaches the shadow copy, so the two sides never share a macro
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic active;

    assign active = i_active_copy == 1'(copy);
    assign ram_address[copy] = active ? i_read_address : i_host_entry;

    for (genvar half = 0; half < HALVES; half++) begin : g_half
      localparam int LSB = half == 0 ? 0 : RU_STORED_LOW_W;
      localparam int WIDTH = half == 0 ? RU_STORED_LOW_W : RU_STORED_W - RU_STORED_LOW_W;

      logic [HEAD_ENTRIES-1:0][WIDTH-1:0] head_r;

      assign ram_enable[copy][half] = active ? i_read_enable : (i_host_enable && (i_host_high == 1'(half)));
      assign ram_write[copy][half]  = !active && i_host_enable && i_host_write && (i_host_high == 1'(half));

      hsd_ram_sp #(
          .DEPTH(ENTRIES),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_clk       (i_clk),
          .i_enable    (ram_enable[copy][half]),
          .i_write     (ram_write[copy][half]),
          .i_address   (ram_address[copy]),
          .i_write_data(stored_write[LSB+:WIDTH]),
          .o_read_data (ram_read_data[copy][LSB+:WIDTH])
      );

      // entries 0 and 1 are also kept in flops, so a symbol start can use them in the cycle its table becomes active
      for (genvar entry = 0; entry < HEAD_ENTRIES; entry++) begin : g_head
        always_ff @(posedge i_clk) begin
          if (ram_write[copy][half] && i_host_entry == ENTRY_W'(entry)) begin
            head_r[entry] <= stored_write[LSB+:WIDTH];
          end
        end

        assign head[copy][entry][LSB+:WIDTH] = head_r[entry];
      end
    end
  end

  for (genvar entry = 0; entry < HEAD_ENTRIES; entry++) begin : g_head
    assign o_head[entry] = ru_entry_t'(head[i_active_copy][entry]);
  end

  // read data follows the copy that was addressed
  always_ff @(posedge i_clk) begin
    read_copy_r <= i_active_copy;
    host_copy_r <= !i_active_copy;
    host_high_r <= i_host_high;
  end

  assign o_read_data = ru_entry_t'(ram_read_data[read_copy_r]);

  // the other macro of the copy was not read, but none of its fields lands in the addressed word
  assign host_register = ru_entry_to_register(ru_entry_t'(ram_read_data[host_copy_r]));
  assign o_host_read_data = host_high_r ? host_register[WORD_W+:WORD_W] : host_register[0+:WORD_W];

`ifndef SYNTHESIS
  initial begin
    assert (RU_STORED_W'(ru_entry_from_register({WORD_W'(0), {WORD_W{1'b1}}})) >> RU_STORED_LOW_W == '0)
    else $fatal(1, "a field of the low word is stored in the high macro");
    assert (RU_STORED_W'(ru_entry_from_register({{WORD_W{1'b1}}, WORD_W'(0)})) << (RU_STORED_W - RU_STORED_LOW_W) == '0)
    else $fatal(1, "a field of the high word is stored in the low macro");
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_check
    property p_active_never_written;
      @(posedge i_clk) disable iff (!i_rst_n) (i_active_copy == 1'(copy)) |-> ram_write[copy] == '0;
    endproperty
    a_active_never_written :
    assert property (p_active_never_written);
  end

  property p_head_stable;
    @(posedge i_clk) disable iff (!i_rst_n) $stable(
        i_active_copy
    ) && !$isunknown(
        $past(o_head)
    ) |-> $stable(
        o_head
    );
  endproperty
  a_head_stable :
  assert property (p_head_stable);

  property p_write_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) i_host_write |-> i_host_enable;
  endproperty
  a_write_enabled :
  assert property (p_write_enabled);
`endif

endmodule
