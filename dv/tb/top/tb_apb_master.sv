module tb_apb_master
  import hsd_pkg::*;
  import tb_pkg::*;
(
    input  logic                               clk,
    input  longint unsigned                    cycle,
    output logic                               psel,
    output logic                               penable,
    output logic                               pwrite,
    output logic            [  APB_ADDR_W-1:0] paddr,
    output logic            [  APB_DATA_W-1:0] pwdata,
    output logic            [APB_DATA_W/8-1:0] pstrb,
    output logic            [             2:0] pprot,
    input  logic            [  APB_DATA_W-1:0] prdata,
    input  logic                               pready,
    input  logic                               pslverr
);

  localparam int WAIT_LIMIT = 16;

  bit abort;
  longint unsigned access_cycle;
  longint unsigned last_done_cycle;
  int unsigned transfers;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    abort = 0;
    access_cycle = 0;
    last_done_cycle = 0;
    transfers = 0;
  end

  task automatic setup(input logic write, input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] wdata,
                       input logic [APB_DATA_W/8-1:0] strobe);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? wdata : APB_DATA_W'($urandom);
    pstrb <= write ? strobe : '0;
    pprot <= 3'($urandom);
  endtask

  // called right after a clock edge, so the setup phase is the next cycle; returns after the edge that
  // completes the access phase and leaves the bus as it is, so that a transfer can follow at once. The
  // caller calls idle before waiting, and never in the same step as a transfer, because two nonblocking
  // writes of one signal in one step are not ordered alike by every simulator.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] wdata,
                          input logic [APB_DATA_W/8-1:0] strobe, output logic [APB_DATA_W-1:0] rdata,
                          output logic slverr, output int wait_states, output bit completed);
    setup(write, address, wdata, strobe);
    @(posedge clk);
    penable <= 1;
    wait_states = 0;
    completed = 0;
    rdata = 'x;
    slverr = 'x;
    forever begin
      @(posedge clk);
      if (wait_states == 0) access_cycle = cycle;
      if (abort) break;
      if (pready) begin
        rdata = prdata;
        slverr = pslverr;
        completed = 1;
        break;
      end
      wait_states++;
      if (wait_states > WAIT_LIMIT) break;
    end
    if (completed) begin
      transfers++;
      last_done_cycle = cycle;
    end
  endtask

  task automatic idle();
    psel <= 0;
    penable <= 0;
  endtask

endmodule
