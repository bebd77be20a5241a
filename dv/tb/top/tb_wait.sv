module tb_wait
  import hsd_pkg::*;
  import tb_pkg::*;
  import tb_util_pkg::*;
(
    input logic            clk,
    input longint unsigned cycle,
    input logic            rst_n,
    input logic            ch_tvalid,
    input logic            ch_tready,
    input logic            data_tvalid,
    input logic            data_tready,
    input logic            llr_tvalid,
    input logic            llr_tready,
    input logic            head_waits
);

  // register slice, QR input register, QR, pair buffer, bank port taken by the reads of the data head and two
  // tones behind it, written count register, readiness register
  localparam int SLICE_CYCLES = 2;
  localparam int PORT_CYCLES = 3;
  localparam int WAIT_BOUND = SLICE_CYCLES + 1 + SQR_DEPTH + 1 + PORT_CYCLES + 1 + 1;

  string phase_name;
  bit active;
  int needs[$];
  longint unsigned channel_accepted[$];
  int unsigned beat;
  int waited;
  bit stall_before;

  // run totals
  int worst;
  int unsigned beats_measured;

  initial begin
    phase_name = "";
    active = 0;
    worst = 0;
    beats_measured = 0;
  end

  task automatic begin_phase(input string name, input string directory);
    phase_name = name;
    needs = read_values({directory, "/waits.txt"});
    channel_accepted.delete();
    beat = 0;
    waited = 0;
    stall_before = 0;
    active = 1;
  endtask

  task automatic end_phase(input bit was_cut);
    if (!was_cut)
      check(beat == needs.size(), $sformatf(
            "%s: %0d data beats accepted, waits.txt lists %0d", phase_name, beat, needs.size()));
    active = 0;
  endtask

  // A refused cycle counts once the channel beat that completes the needed pair, or ends its set short, has
  // been accepted, unless the cycle before was an output stall or the data head of the cycle cannot be decided
  // in it, which is how a late a priori stream holds the data port.
  function automatic bit counts(input int index);
    int needed;
    if (stall_before || head_waits) return 0;
    if (index >= needs.size()) return 1;
    needed = needs[index];
    if (needed < 0) return 1;
    return needed < channel_accepted.size() && cycle >= channel_accepted[needed];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      waited = 0;
      stall_before = 0;
    end else if (active) begin
      if (ch_tvalid && ch_tready) channel_accepted.push_back(cycle);
      if (data_tvalid && !data_tready && counts(int'(beat))) waited++;
      if (data_tvalid && data_tready) begin
        if (waited > worst) worst = waited;
        beats_measured++;
        check(waited <= WAIT_BOUND, $sformatf(
              "%s: data beat %0d accepted after a wait of %0d cycles, bound %0d", phase_name, beat, waited, WAIT_BOUND
              ));
        beat++;
        waited = 0;
      end
      stall_before = llr_tvalid && !llr_tready;
    end
  end

endmodule
