module ram_1r1w_check #(
    parameter string NAME = "ram",
    parameter int DEPTH = 512,
    parameter int WIDTH = 64,
    parameter int OPERATIONS = 20000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int ADDRESS_W = $clog2(DEPTH);

  logic write = 1'b0;
  logic read = 1'b0;
  logic [ADDRESS_W-1:0] write_address = '0;
  logic [ADDRESS_W-1:0] read_address = '0;
  logic [WIDTH-1:0] write_data = '0;
  logic [WIDTH-1:0] read_data;

  hsd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk          (clk),
      .i_write        (write),
      .i_write_address(write_address),
      .i_write_data   (write_data),
      .i_read         (read),
      .i_read_address (read_address),
      .o_read_data    (read_data)
  );

  logic [WIDTH-1:0] shadow[DEPTH];
  bit known[DEPTH];

  function automatic logic [WIDTH-1:0] noise();
    logic [WIDTH+31:0] bits;
    for (int chunk = 0; chunk <= WIDTH / 32; chunk++) bits[chunk*32+:32] = $urandom;
    return bits[WIDTH-1:0];
  endfunction

  // random reads and writes of different words in the same cycle, each read checked in the next cycle
  initial begin
    bit read_pending;
    bit held_read;
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] held;
    int reads_checked;
    done = 1'b0;
    passed = 0;
    failed = 0;
    read_pending = 1'b0;
    held_read = 1'b0;
    reads_checked = 0;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      bit check_read;
      bit check_held;
      logic [WIDTH-1:0] check_expected;
      @(posedge clk);
      #1;
      check_read = read_pending;
      check_held = held_read;
      check_expected = expected;

      // the next operation is applied before the result of the last read is looked at
      held_read = read_pending && $urandom_range(0, 7) == 0;
      read_pending = 1'b0;
      write = 1'($urandom_range(0, 1));
      write_address = ADDRESS_W'($urandom_range(0, DEPTH - 1));
      write_data = noise();
      read = !held_read && $urandom_range(0, 3) != 0;
      read_address = ADDRESS_W'($urandom_range(0, DEPTH - 1));
      if (write && read && read_address == write_address) read = 1'b0;
      if (read && known[read_address]) begin
        read_pending = 1'b1;
        expected = shadow[read_address];
      end
      if (write) begin
        shadow[write_address] = write_data;
        known[write_address]  = 1'b1;
      end
      #1;

      if (check_read) begin
        if (read_data === check_expected) begin
          passed++;
          reads_checked++;
        end else begin
          failed++;
          $error("%s: read data %h, expected %h", NAME, read_data, check_expected);
        end
        held = read_data;
      end

      // a cycle without a read must not keep the last data, the macro model replaces it
      if (check_held) begin
        if (read_data !== held) passed++;
        else begin
          failed++;
          $error("%s: read data held through a cycle without a read", NAME);
        end
      end
    end
    @(posedge clk);
    #1;
    write = 1'b0;
    read  = 1'b0;
    if (reads_checked > OPERATIONS / 8) passed++;
    else begin
      failed++;
      $error("%s: only %0d reads checked", NAME, reads_checked);
    end
    $display("%s: %0d reads checked", NAME, reads_checked);
    done = 1'b1;
  end

endmodule
