module ram_check #(
    parameter string NAME = "ram",
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int OPERATIONS = 20000,
    parameter longint unsigned SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int ADDRESS_W = $clog2(DEPTH);

  logic enable;
  logic write;
  logic [ADDRESS_W-1:0] address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  hsd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk       (clk),
      .i_enable    (enable),
      .i_write     (write),
      .i_address   (address),
      .i_write_data(write_data),
      .o_read_data (read_data)
  );

  logic [WIDTH-1:0] shadow[DEPTH];
  bit known[DEPTH];
  longint unsigned rng;

  function automatic int unsigned draw(input int unsigned range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return int'(rng % longint'(range));
  endfunction

  function automatic logic [WIDTH-1:0] noise();
    logic [WIDTH+63:0] bits;
    for (int chunk = 0; chunk <= WIDTH / 32; chunk++) begin
      bits[chunk*32+:32] = 32'(draw(32'hffff_ffff));
    end
    return bits[WIDTH-1:0];
  endfunction

  // random reads and writes against a shadow copy; inputs change shortly after the rising edge, so a read
  // result is checked while the next address is already applied
  initial begin
    bit read_issued;
    bit held_issued;
    bit read_pending;
    bit held_pending;
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] expected_issued;
    logic [WIDTH-1:0] last_read;
    rng = SEED;
    passed = 0;
    failed = 0;
    done = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    read_issued = 1'b0;
    held_issued = 1'b0;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      int kind;
      @(posedge clk);
      read_pending = read_issued;
      held_pending = held_issued;
      expected = expected_issued;

      #0.5;
      kind = draw(10);
      held_issued = read_pending && kind == 0;
      enable = kind != 0;
      write = kind >= 6;
      address = ADDRESS_W'(draw(DEPTH));
      write_data = noise();
      read_issued = enable && !write && known[address];
      expected_issued = shadow[address];
      if (enable && write) begin
        shadow[address] = write_data;
        known[address]  = 1'b1;
      end

      @(negedge clk);
      if (read_pending) begin
        if (read_data !== expected) begin
          failed++;
          $error("%s: read %h, expected %h", NAME, read_data, expected);
        end else begin
          passed++;
        end
        last_read = read_data;
      end
      if (held_pending) begin
        if (read_data === last_read) begin
          failed++;
          $error("%s: output held after a cycle without a read", NAME);
        end else begin
          passed++;
        end
      end
    end
    @(posedge clk);
    #0.5;
    enable = 1'b0;
    done   = 1'b1;
  end

endmodule
