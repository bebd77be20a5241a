module tb_scoreboard
  import hsd_pkg::*;
  import tb_pkg::*;
(
    input logic                               clk,
    input longint unsigned                    cycle,
    input logic                               rst_n,
    input logic                               data_tvalid,
    input logic                               data_tready,
    input logic            [DATA_TUSER_W-1:0] data_tuser,
    input logic                               data_tlast,
    input logic                               llr_tvalid,
    input logic                               llr_tready,
    input logic            [ LLR_TDATA_W-1:0] llr_tdata,
    input logic            [ LLR_TKEEP_W-1:0] llr_tkeep,
    input logic            [ LLR_TUSER_W-1:0] llr_tuser,
    input logic                               llr_tlast
);

  typedef struct {
    longint unsigned accepted;
    longint unsigned stalls_before;
    bit symbol_end;
    bit symbol_unbroken;
    longint unsigned symbol_first;
    longint unsigned symbol_stalls_before;
  } tone_record_t;

  // phase state
  string phase_name;
  bit active;
  bit hard;
  llr_item_t expected[$];
  logic [LLR_TKEEP_W-1:0] sent[$];
  int unsigned received;

  // run totals
  int latency;
  longint unsigned stall_count;
  int unsigned tones_measured;
  int latency_min;
  int latency_max;
  int unsigned symbols_timed;
  int unsigned symbols_timed_phase;
  int unsigned beats_total;

  tone_record_t in_flight[$];
  bit head_presented;
  bit in_symbol;
  int tone;
  longint unsigned symbol_first;
  longint unsigned symbol_stalls_before;
  longint unsigned previous_accept;
  bit symbol_unbroken;

  initial begin
    phase_name = "";
    active = 0;
    hard = 0;
    received = 0;
    latency = -1;
    stall_count = 0;
    tones_measured = 0;
    latency_min = 0;
    latency_max = 0;
    symbols_timed = 0;
    symbols_timed_phase = 0;
    beats_total = 0;
    head_presented = 0;
    in_symbol = 0;
    tone = 0;
    symbol_first = 0;
    symbol_stalls_before = 0;
    previous_accept = 0;
    symbol_unbroken = 0;
  end

  task automatic begin_phase(input string name, input string directory, input bit check_signs);
    phase_name = name;
    received = 0;
    symbols_timed_phase = 0;
    hard = check_signs;
    void'(read_llr({directory, "/llr_expected.hex"}, expected));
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
      check(symbols_timed_phase > 0, $sformatf("%s: no symbol passed with the output never stalled", phase_name));
    active = 0;
  endtask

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
        byte_index = lane * LANE_LLR + j;
        if (llr_tdata[8*byte_index+:8] !== want.tdata[8*byte_index+:8]) begin
          diff = {
            diff,
            $sformatf(
                " lane %0d llr %0d is %0d want %0d",
                lane,
                j,
                $signed(
                    llr_tdata[8*byte_index+:8]
                ),
                $signed(
                    want.tdata[8*byte_index+:8]
                )
            )
          };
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

  function automatic void measure(input tone_record_t record);
    int measured;
    longint unsigned stalls;
    stalls   = stall_count - record.stalls_before;
    measured = int'(cycle - record.accepted - stalls);
    if (tones_measured == 0) begin
      latency_min = measured;
      latency_max = measured;
    end else begin
      if (measured < latency_min) latency_min = measured;
      if (measured > latency_max) latency_max = measured;
    end
    tones_measured++;
    check(measured == latency, $sformatf(
          "%s: llr beat %0d measured latency %0d (accepted %0d, presented %0d, %0d stalls), register %0d",
          phase_name,
          received,
          measured,
          record.accepted,
          cycle,
          stalls,
          latency
          ));
    if (record.symbol_end && record.symbol_unbroken && stall_count == record.symbol_stalls_before) begin
      symbols_timed++;
      symbols_timed_phase++;
      check(cycle - record.symbol_first + 1 == longint'(N_TONE) + longint'(latency), $sformatf(
            "%s: symbol took %0d cycles from first acceptance to last output, want %0d",
            phase_name,
            cycle - record.symbol_first + 1,
            N_TONE + latency
            ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight.delete();
      head_presented = 0;
      in_symbol = 0;
    end else begin

      // data acceptance and symbol framing
      if (data_tvalid && data_tready) begin
        tone_record_t record;
        bit emit;
        emit = 0;
        if (data_tuser[DU_START]) begin
          in_symbol = 1;
          tone = 0;
          symbol_first = cycle;
          symbol_stalls_before = stall_count;
          symbol_unbroken = 1;
          emit = 1;
        end else if (in_symbol) begin
          tone++;
          if (cycle != previous_accept + 1) symbol_unbroken = 0;
          emit = 1;
        end
        previous_accept = cycle;
        if (emit) begin
          record.accepted = cycle;
          record.stalls_before = stall_count;
          record.symbol_end = tone == N_TONE - 1;
          record.symbol_unbroken = symbol_unbroken;
          record.symbol_first = symbol_first;
          record.symbol_stalls_before = symbol_stalls_before;
          in_flight.push_back(record);
          if (data_tlast || tone == N_TONE - 1) in_symbol = 0;
        end
      end

      // llr presentation and acceptance
      if (llr_tvalid) begin
        if (!head_presented) begin
          head_presented = 1;
          if (in_flight.size() == 0)
            fail($sformatf("%s: llr beat %0d presented with no data beat in flight", phase_name, received));
          else measure(in_flight[0]);
        end
        if (llr_tready) begin
          head_presented = 0;
          if (in_flight.size() > 0) void'(in_flight.pop_front());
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

      if (llr_tvalid && !llr_tready) stall_count++;
    end
  end

endmodule
