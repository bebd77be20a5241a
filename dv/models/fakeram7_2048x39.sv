module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int WORDS = 2048;
  localparam int BITS = 39;

  logic [BITS-1:0] memory[WORDS];

  function automatic logic [BITS-1:0] noise();
    return BITS'({$urandom, $urandom});
  endfunction

  // contents start as noise, nothing may rely on them
  initial begin
    for (int word = 0; word < WORDS; word++) begin
      memory[word] = noise();
    end
  end

  // the output is replaced by noise after every cycle without a read
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= noise();
    end
  end

  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram7_2048x39: unknown write enable or address");

endmodule
