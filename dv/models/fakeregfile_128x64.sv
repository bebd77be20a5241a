module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 128;
  localparam int BITS = 64;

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

  // a set mask bit writes its data bit
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // the output is replaced by noise after every cycle without a read, and by a read of the word being written
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= noise();
    end
  end

  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}))
  else $error("fakeregfile_128x64: unknown write address or mask");

  assert property (@(posedge rclk) ren_in |-> !$isunknown({raddr_in, wen_in}))
  else $error("fakeregfile_128x64: unknown read address or write enable");

endmodule
