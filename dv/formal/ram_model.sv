// the proof's stand-in for the 256x32 macro, with a free output after every cycle without a read
module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [31:0] memory[4];
  logic [31:0] noise;

  always_ff @(posedge clk) begin
    if (ce_in && we_in) memory[addr_in[1:0]] <= wd_in;
    if (ce_in && !we_in) rd_out <= memory[addr_in[1:0]];
    else rd_out <= noise;
  end

endmodule
