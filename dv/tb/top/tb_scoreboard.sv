module tb_scoreboard
  import hsd_pkg::*;
  import tb_pkg::*;
  import tb_util_pkg::*;
(
    input  logic                               clk,
    input  longint unsigned                    cycle,
    input  logic                               rst_n,
    input  logic                               data_tvalid,
    input  logic                               data_tready,
    input  logic            [DATA_TUSER_W-1:0] data_tuser,
    input  logic                               data_tlast,
    input  logic                               ap_tvalid,
    input  logic                               ap_tready,
    input  logic            [  AP_TUSER_W-1:0] ap_tuser,
    input  logic                               ap_tlast,
    input  logic                               llr_tvalid,
    input  logic                               llr_tready,
    input  logic            [ LLR_TDATA_W-1:0] llr_tdata,
    input  logic            [ LLR_TKEEP_W-1:0] llr_tkeep,
    input  logic            [ LLR_TUSER_W-1:0] llr_tuser,
    input  logic                               llr_tlast,
    output logic                               time_out_end,
    output logic                               head_waits,
    output logic                               start_left,
    output logic                               ppdu_left,
    output logic            [  PPDU_NUM_W-1:0] current_ppdu
);

  // phase state
  string phase_name;
  bit active;
  bit hard;
  llr_item_t expected[$];
  logic [LLR_TKEEP_W-1:0] sent[$];
  int unsigned received;
  int unsigned symbols_before_phase;
  int unsigned timeouts_before_phase;
  int unsigned timeouts_expected;

  // run totals
  apriori_latency_meter meter;
  int unsigned beats_total;

  initial begin
    phase_name = "";
    active = 0;
    hard = 0;
    received = 0;
    symbols_before_phase = 0;
    meter = new(N_TONE);
    beats_total = 0;
  end

  task automatic begin_phase(input string name, input string directory, input bit check_signs);
    phase_name = name;
    received = 0;
    symbols_before_phase = meter.symbols_timed;
    hard = check_signs;
    void'(read_llr({directory, "/llr_expected.hex"}, expected));
    meter.sources = read_values({directory, "/ap_waits.txt"});
    meter.timeout_limit.delete();
    begin
      token_table_t rows;
      rows = read_tokens({directory, "/ap_timeouts.txt"}, 2, 0);
      foreach (rows[index]) meter.timeout_limit[int'(rows[index][0])] = int'(rows[index][1]);
    end
    meter.label = name;
    timeouts_before_phase = meter.timeouts_measured;
    timeouts_expected = meter.timeout_limit.num();
    if (hard) void'(read_sent({directory, "/sent_bits.hex"}, sent));
    else sent.delete();
    if (hard && sent.size() != expected.size())
      fail($sformatf("%s: sent_bits.hex has %0d lines for %0d llr beats", name, sent.size(), expected.size()));
    active = 1;
  endtask

  function automatic bit all_received();
    return received >= expected.size();
  endfunction

  task automatic end_phase(input bit was_cut, input bit throughput_required);
    if (!was_cut)
      check(received == expected.size(), $sformatf(
            "%s: %0d llr beats received, %0d expected", phase_name, received, expected.size()));
    if (throughput_required)
      check(meter.symbols_timed > symbols_before_phase, $sformatf(
            "%s: no symbol passed with the output never stalled", phase_name));
    if (!was_cut)
      check(meter.timeouts_measured - timeouts_before_phase == timeouts_expected, $sformatf(
            "%s: %0d of %0d a priori time-outs measured",
            phase_name,
            meter.timeouts_measured - timeouts_before_phase,
            timeouts_expected
            ));
    active = 0;
  endtask

  function automatic int unsigned phase_timeouts();
    return meter.timeouts_measured - timeouts_before_phase;
  endfunction

  function automatic void compare(input int index);
    llr_item_t want;
    string diff;
    want = expected[index];
    diff = "";
    if ((llr_tuser & want.tuser_mask) !== (want.tuser & want.tuser_mask))
      diff = {diff, $sformatf(" tuser %h want %h under mask %h", llr_tuser, want.tuser, want.tuser_mask)};
    if (llr_tlast !== want.tlast) diff = {diff, $sformatf(" tlast %b want %b", llr_tlast, want.tlast)};
    if (llr_tkeep !== want.tkeep) diff = {diff, $sformatf(" tkeep %h want %h", llr_tkeep, want.tkeep)};
    if (llr_tdata !== want.tdata) begin
      for (int lane = 0; lane < N_STREAM; lane++)
      for (int j = 0; j < LANE_LLR; j++) begin
        int byte_index;
        logic signed [7:0] got_llr;
        logic signed [7:0] want_llr;
        byte_index = lane * LANE_LLR + j;
        // copied to signed bytes first, because $signed of the part-select prints wrong values in Verilator
        got_llr = llr_tdata[8*byte_index+:8];
        want_llr = want.tdata[8*byte_index+:8];
        if (got_llr !== want_llr) begin
          diff = {diff, $sformatf(" lane %0d llr %0d is %0d want %0d", lane, j, got_llr, want_llr)};
          break;
        end
      end
    end
    check(diff == "", $sformatf("%s: llr beat %0d (%s):%s", phase_name, index, describe_beat(want), diff));
  endfunction

  function automatic void check_signs(input int index);
    logic [LLR_TKEEP_W-1:0] bits;
    int wrong;
    bits = sent[index];
    if (llr_tuser[LU_NO_CHANNEL] || $isunknown(bits)) return;
    wrong = 0;
    for (int byte_index = 0; byte_index < LLR_TKEEP_W; byte_index++)
    if (llr_tkeep[byte_index] && llr_tdata[8*byte_index+7] !== bits[byte_index]) wrong++;
    check(wrong == 0, $sformatf(
          "%s: llr beat %0d tone %0d: %0d signs disagree with the sent bits",
          phase_name,
          index,
          tuser_tone(
              llr_tuser
          ),
          wrong
          ));
  endfunction

  // Outputs for the other checkers, each for the cycle after this edge: a time-out at its end, a data head that
  // cannot be decided in it, a start tone that left at the edge before, and the current ppdu at its start.
  initial begin
    time_out_end = 0;
    head_waits = 0;
    start_left = 0;
    ppdu_left = 0;
    current_ppdu = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      meter.clear();
      time_out_end <= 0;
      head_waits <= 0;
      start_left <= 0;
      ppdu_left <= 0;
      current_ppdu <= '0;
    end else begin
      if (ap_tvalid && ap_tready) meter.take_apriori(ap_tuser, ap_tlast);
      meter.sample(cycle, data_tvalid && data_tready, data_tuser[DU_START], data_tlast, {
                   data_tuser[DU_MARK] && data_tuser[DU_PPDU],
                   data_tuser[DU_PPDU_NUM+:PPDU_NUM_W],
                   data_tuser[DU_SYMBOL+:SYMCNT_W]
                   }, ap_tvalid && ap_tready, llr_tvalid, llr_tready, phase_name, received);
      foreach (meter.results[index]) check(meter.results[index].ok, meter.results[index].what);
      meter.results.delete();
      check(meter.slice_count() <= 1, $sformatf(
            "%s: data beat accepted in cycle %0d while the data head stays", phase_name, cycle));
      time_out_end <= active && meter.time_out_next(cycle);
      head_waits <= meter.head_waits_next(cycle);
      start_left <= meter.start_left;
      ppdu_left <= meter.start_left && meter.start_left_fields[PPDU_NUM_W+SYMCNT_W];
      if (meter.start_left) current_ppdu <= PPDU_NUM_W'(meter.start_left_fields >> SYMCNT_W);

      if (llr_tvalid && llr_tready) begin
        beats_total++;
        if (!active || received >= expected.size()) begin
          fail($sformatf(
               "%s: unexpected llr beat %0d (%s)",
               phase_name,
               received,
               describe_beat(
                   '{tdata: llr_tdata, tkeep: llr_tkeep, tuser: llr_tuser, tuser_mask: '1, tlast: llr_tlast}
               )
               ));
        end else begin
          compare(received);
          if (hard) check_signs(received);
        end
        received++;
      end
    end
  end

endmodule
