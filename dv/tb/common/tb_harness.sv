module tb_harness #(
    parameter longint RESET_CYCLES     = 4,
    parameter longint MID_RESET_START  = 0,
    parameter longint MID_RESET_CYCLES = 0,
    parameter int     FREEZE_PERCENT   = 8,
    parameter int     FREEZE_BURST_MAX = 5,
    parameter longint WATCHDOG_CYCLES  = 200000
) (
    output logic   clk,
    output logic   rst_n,
    output logic   freeze,
    output longint live
);

  longint cycle;
  int     freeze_left;

  // set the harness state in the clock process, not in an initial of its own. Verilator then keeps the updates
  // below nonblocking and runs this block ahead of the benches, so the shared $urandom stream is drawn in a fixed order.
  initial begin
    cycle = 0;
    live = 0;
    rst_n = 1'b0;
    freeze = 1'b0;
    freeze_left = 0;
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // reset at the start and optionally once in mid-traffic, random freeze bursts
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !(cycle < RESET_CYCLES || (cycle >= MID_RESET_START && cycle < MID_RESET_START + MID_RESET_CYCLES));
    if (rst_n && !freeze) live <= live + 1;
    if (freeze_left > 0) begin
      freeze <= 1'b1;
      freeze_left <= freeze_left - 1;
    end else if ($urandom_range(99) < FREEZE_PERCENT) begin
      freeze <= 1'b1;
      freeze_left <= $urandom_range(FREEZE_BURST_MAX);
    end else begin
      freeze <= 1'b0;
    end
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

endmodule
