module tb;
  import hsd_pkg::*;

  localparam int TONES = 8;
  localparam int SYMBOLS = 600;
  localparam int CYCLE_LIMIT = 400000;
  localparam int STALL_LIMIT = 2000;

  typedef enum int {
    AP_GOOD,
    AP_NO_TLAST,
    AP_NO_START,
    AP_SHORT,
    AP_LONG,
    AP_CUT
  } ap_kind_e;

  typedef struct {
    logic [AP_TDATA_W-1:0] data;
    logic [AP_TKEEP_W-1:0] keep;
    bit                    start;
    bit                    last;
  } ap_beat_t;

  typedef struct {
    bit start;
    bit ppdu;
    bit last;
  } data_beat_t;

  typedef enum int {
    DATA_FULL,
    DATA_SHORT,
    DATA_CUT
  } data_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // register stand-in, with the values after this cycle's write and commit
  logic ap_enable = 1'b0;
  logic ap_enable_shadow = 1'b0;
  logic commit_pending = 1'b0;
  logic commit_write = 1'b0;
  logic shadow_write = 1'b0;
  logic shadow_value = 1'b0;
  logic commit_apply;
  logic ap_enable_next;
  logic ap_enable_shadow_next;
  logic commit_pending_next;

  // a priori source
  logic ap_tvalid = 1'b0;
  logic ap_tready;
  logic [AP_TDATA_W-1:0] ap_tdata = '0;
  logic [AP_TKEEP_W-1:0] ap_tkeep = '0;
  logic [AP_TUSER_W-1:0] ap_tuser = '0;
  logic ap_tlast = 1'b0;
  ap_beat_t ap_stream[$];
  int ap_sent;

  // data port stand-in with a registered ready
  data_beat_t data_queue[$];
  logic data_valid = 1'b0;
  bit data_hold = 1'b0;
  bit ap_hold = 1'b0;
  logic refused_before = 1'b0;
  data_beat_t beat = '{default: 0};
  logic tready_r = 1'b0;
  logic in_symbol_r = 1'b0;
  logic [TONE_W-1:0] tone_r = '0;
  logic [TONE_W-1:0] tone;
  logic is_tone;
  logic final_tone;
  logic accept;
  logic in_symbol_nxt;
  int gate_percent = 80;
  bit gate_forced = 1'b0;

  logic ready_next;
  logic joined;
  logic [AP_TDATA_W-1:0] bytes;
  logic framing_error;

  // reference state, from the framing rules
  int ref_index;
  bit ref_hunt;
  bit ref_open;
  bit ref_zero_rest;
  int ref_errors;
  int dut_errors;
  int tones_checked;
  int joins_seen;
  int passed;
  int failed;
  int cycle;
  int idle_cycles;
  int late_starts;
  int late_waits;
  int commit_joins;
  int commit_clears;
  bit after_late;
  bit count_commits;
  int resets;
  bit trace = $test$plusargs("trace");

  // the buffer's ram wrapper at the shipped shape, at the reduced width, and at a depth and width off the tiles
  logic [2:0] ram_done;
  int ram_passed[3];
  int ram_failed[3];

  ram_1r1w_check #(
      .NAME ("ram 512x384"),
      .DEPTH(512),
      .WIDTH(384)
  ) u_ram_shipped (
      .clk   (clk),
      .done  (ram_done[0]),
      .passed(ram_passed[0]),
      .failed(ram_failed[0])
  );

  ram_1r1w_check #(
      .NAME ("ram 512x64"),
      .DEPTH(512),
      .WIDTH(64)
  ) u_ram_reduced (
      .clk   (clk),
      .done  (ram_done[1]),
      .passed(ram_passed[1]),
      .failed(ram_failed[1])
  );

  ram_1r1w_check #(
      .NAME ("ram 300x100"),
      .DEPTH(300),
      .WIDTH(100)
  ) u_ram_odd (
      .clk   (clk),
      .done  (ram_done[2]),
      .passed(ram_passed[2]),
      .failed(ram_failed[2])
  );

  hsd_ingress_apriori u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_ap_tvalid            (ap_tvalid),
      .o_ap_tready            (ap_tready),
      .i_ap_tdata             (ap_tdata),
      .i_ap_tkeep             (ap_tkeep),
      .i_ap_tuser             (ap_tuser),
      .i_ap_tlast             (ap_tlast),
      .i_ap_enable            (ap_enable),
      .i_ap_enable_shadow     (ap_enable_shadow),
      .i_commit_pending       (commit_pending),
      .i_ap_enable_next       (ap_enable_next),
      .i_ap_enable_shadow_next(ap_enable_shadow_next),
      .i_commit_pending_next  (commit_pending_next),
      .i_beat_valid           (data_valid),
      .i_beat_tone            (is_tone),
      .i_beat_start           (beat.start),
      .i_beat_ppdu            (beat.ppdu),
      .i_beat_final           (final_tone),
      .i_accept               (accept),
      .i_symbol_open_next     (in_symbol_nxt),
      .o_ready_next           (ready_next),
      .o_joined               (joined),
      .o_bytes                (bytes),
      .o_framing_error        (framing_error)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [AP_TDATA_W-1:0] masked(input ap_beat_t ap_beat);
    logic [AP_TDATA_W-1:0] value;
    for (int lane_byte = 0; lane_byte < AP_TKEEP_W; lane_byte++) begin
      value[8*lane_byte+:8] = ap_beat.keep[lane_byte] ? ap_beat.data[8*lane_byte+:8] : 8'd0;
    end
    return value;
  endfunction

  // a beat carries its stream index in its low word, so a join names the beat it took
  function automatic ap_beat_t make_beat(input bit start, input bit last);
    ap_beat_t ap_beat;
    for (int word = 0; word < AP_TDATA_W / 32; word++) ap_beat.data[32*word+:32] = $urandom;
    ap_beat.data[31:0] = ap_stream.size();
    ap_beat.keep = {AP_TKEEP_W{1'b1}};
    if ($urandom_range(0, 3) == 0) begin
      for (int lane_byte = 4; lane_byte < AP_TKEEP_W; lane_byte++) ap_beat.keep[lane_byte] = 1'($urandom_range(0, 1));
    end
    ap_beat.start = start;
    ap_beat.last  = last;
    return ap_beat;
  endfunction

  task automatic add_ap_symbol(input ap_kind_e kind, input int short_length = 0);
    int length;
    length = kind == AP_SHORT || kind == AP_CUT ? $urandom_range(1, TONES - 1) :
        kind == AP_LONG ? TONES + $urandom_range(1, 3) : TONES;
    if (short_length > 0) length = short_length;
    for (int position = 0; position < length; position++) begin
      ap_stream.push_back(
          make_beat(
          position == 0 && kind != AP_NO_START, position == length - 1 && kind != AP_NO_TLAST && kind != AP_CUT));
    end
  endtask

  // the framing rules for the data tone accepted now, in acceptance order and independent of timing
  function automatic logic [AP_TDATA_W-1:0] reference_tone(input bit start, input int position, input bit enable);
    ap_beat_t head;
    bit open_error;
    if (start) ref_zero_rest = 1'b0;
    if (!enable || !start && ref_zero_rest) return '0;
    if (ref_index >= ap_stream.size()) begin
      check(1'b0, "reference ran out of a priori beats");
      return '0;
    end
    if (start) begin
      // a start that found an unfinished symbol raises one error, whatever head it then meets
      open_error = !ref_hunt && ref_open;
      if (open_error) begin
        ref_errors++;
        ref_hunt = 1'b1;
      end
      if (ref_hunt) begin
        while (ref_index < ap_stream.size() - 1 && !ap_stream[ref_index].start) ref_index++;
        ref_hunt = 1'b0;
        ref_open = 1'b0;
      end
      head = ap_stream[ref_index];
      ref_index++;
      if (head.start && !head.last) begin
        ref_open = 1'b1;
        return masked(head);
      end
      if (!open_error) ref_errors++;
      ref_hunt = 1'b1;
      ref_open = 1'b0;
      ref_zero_rest = 1'b1;
      return '0;
    end
    head = ap_stream[ref_index];
    if (head.start) begin
      ref_errors++;
      ref_open = 1'b0;
      ref_zero_rest = 1'b1;
      return '0;
    end
    ref_index++;
    if (head.last && position != TONES - 1) begin
      ref_errors++;
      ref_hunt = 1'b1;
      ref_open = 1'b0;
      ref_zero_rest = 1'b1;
      return '0;
    end
    if (position == TONES - 1 && !head.last) begin
      ref_errors++;
      ref_hunt = 1'b1;
      ref_open = 1'b0;
      return '0;
    end
    ref_open = position != TONES - 1;
    return masked(head);
  endfunction

  // A start inside a data symbol in its first cycle is accepted with zero bytes and one event, and its a priori
  // beat is owed: it is settled like a waiting start and discarded, or judged as an error of its own.
  function automatic void reference_late_start();
    ap_beat_t head;
    ref_zero_rest = 1'b0;
    ref_errors++;
    if (!ref_hunt && ref_open) ref_hunt = 1'b1;
    if (ref_hunt) begin
      while (ref_index < ap_stream.size() - 1 && !ap_stream[ref_index].start) ref_index++;
      ref_hunt = 1'b0;
      ref_open = 1'b0;
    end
    if (ref_index >= ap_stream.size()) begin
      check(1'b0, "reference ran out of a priori beats");
      return;
    end
    head = ap_stream[ref_index];
    ref_index++;
    if (head.start && !head.last) begin
      ref_open = 1'b1;
      return;
    end
    ref_errors++;
    ref_hunt = 1'b1;
    ref_open = 1'b0;
    ref_zero_rest = 1'b1;
  endfunction

  // data side decode, every input of the dut comes from a register of this testbench
  assign tone = beat.start ? '0 : tone_r;
  assign is_tone = beat.start || in_symbol_r;
  assign final_tone = tone == TONE_W'(TONES - 1);
  assign accept = data_valid && tready_r && rst_n;

  always_comb begin
    in_symbol_nxt = in_symbol_r;
    if (accept && is_tone) in_symbol_nxt = !(beat.last || final_tone);
  end

  // register block rules: writes are refused while a commit is pending, a ppdu start applies the commit
  assign commit_apply = accept && beat.ppdu && commit_pending;
  assign commit_pending_next = (commit_write && !commit_pending) || (commit_pending && !commit_apply);
  assign ap_enable_next = commit_apply ? ap_enable_shadow : ap_enable;
  assign ap_enable_shadow_next = shadow_write && !commit_pending ? shadow_value : ap_enable_shadow;

  always @(posedge clk) begin
    logic [AP_TDATA_W-1:0] expected;
    bit enable;
    bit late;
    bit more;
    cycle++;
    if (!rst_n) begin
      commit_pending <= 1'b0;
      ap_enable <= 1'b0;
      ap_enable_shadow <= 1'b0;
      tready_r <= 1'b1;
      refused_before <= 1'b0;
      after_late = 1'b0;
      in_symbol_r <= 1'b0;
      tone_r <= '0;
      data_valid <= 1'b0;
      if (ap_sent >= ap_stream.size()) ap_tvalid <= 1'b0;
    end else begin
      // checks of the tone accepted now
      check(!$isunknown(framing_error), "unknown framing error");
      check(!ap_tready || ap_enable || commit_pending && ap_enable_shadow, "a priori ready while disabled");
      if (framing_error) dut_errors++;
      if (trace && (u_dut.pop || accept || framing_error))
        $display(
            "%0d: pop %b head %0d start %b last %b | accept %b start %b tone %0d joined %b | hunt %b open %b owed %b zero %b | err %b | en %b sh %b pend %b",
            cycle,
            u_dut.pop,
            u_dut.head.data[31:0],
            u_dut.head.start,
            u_dut.head.last,
            accept && is_tone,
            beat.start,
            tone,
            joined,
            u_dut.hunt_r,
            u_dut.open_r,
            u_dut.owed_r,
            u_dut.zero_rest_r,
            framing_error,
            ap_enable,
            ap_enable_shadow,
            commit_pending
        );
      if (data_valid && !accept && is_tone && !beat.start && after_late) late_waits++;
      if (accept && is_tone) begin
        enable = beat.start && beat.ppdu && commit_pending ? ap_enable_shadow : ap_enable;
        // the readiness of a start inside a data symbol in its first cycle was decided for the next tone
        late = beat.start && enable && in_symbol_r && !refused_before;
        after_late = late;
        if (late) begin
          late_starts++;
          reference_late_start();
          expected = '0;
        end else begin
          expected = reference_tone(beat.start, int'(tone), enable);
        end
        tones_checked++;
        if (joined) joins_seen++;
        check(bytes === expected, $sformatf("tone %0d: bytes %h, expected %h", tone, bytes[31:0], expected[31:0]));
        check(joined === (expected != '0), $sformatf("tone %0d: joined flag %b", tone, joined));
        if (count_commits && beat.ppdu && commit_pending && ap_enable_shadow) begin
          commit_joins++;
          check(joined === 1'b1 && framing_error === 1'b0, "ppdu start that applies a commit not joined");
        end
        if (count_commits && beat.ppdu && commit_pending && !ap_enable_shadow && ap_enable) begin
          commit_clears++;
          check(joined === 1'b0, "ppdu start that clears the enable joined");
        end
      end

      // register stand-in
      commit_pending <= commit_pending_next;
      ap_enable <= ap_enable_next;
      ap_enable_shadow <= ap_enable_shadow_next;

      // data port stand-in
      tready_r <= ready_next && (gate_forced || $urandom_range(1, 100) <= gate_percent);
      in_symbol_r <= in_symbol_nxt;
      if (accept && is_tone) tone_r <= tone + 1'b1;

      // sources, a data beat and an a priori beat stay until taken
      if (accept) void'(data_queue.pop_front());
      refused_before <= data_valid && !accept;
      more = data_queue.size() > 0 &&
          (data_valid && !accept || !data_hold && (gate_forced || $urandom_range(0, 3) != 0));
      data_valid <= more;
      if (more) beat <= data_queue[0];
      if (ap_tvalid && ap_tready) ap_sent++;
      if (ap_sent < ap_stream.size() && (ap_tvalid && !ap_tready || !ap_hold && (gate_forced || $urandom_range(
              0, 4
          ) != 0))) begin
        ap_tvalid <= 1'b1;
        ap_tdata  <= ap_stream[ap_sent].data;
        ap_tkeep  <= ap_stream[ap_sent].keep;
        ap_tuser  <= AP_TUSER_W'(ap_stream[ap_sent].start);
        ap_tlast  <= ap_stream[ap_sent].last;
      end else begin
        ap_tvalid <= 1'b0;
      end
    end
  end

  // a data symbol ends at its TLAST, which comes early on a short symbol, and a cut symbol has none, so the next
  // start comes inside it
  task automatic push_symbol(input bit ppdu, input int length = TONES, input bit with_last = 1'b1);
    for (int position = 0; position < length; position++) begin
      data_queue.push_back('{start: position == 0, ppdu: ppdu && position == 0,
                           last: with_last && position == length - 1});
    end
  endtask

  // register writes, each one cycle long
  task automatic write_commit();
    @(negedge clk);
    commit_write = 1'b1;
    @(negedge clk);
    commit_write = 1'b0;
  endtask

  task automatic write_shadow(input bit enable);
    @(negedge clk);
    shadow_write = 1'b1;
    shadow_value = enable;
    @(negedge clk);
    shadow_write = 1'b0;
  endtask

  task automatic drain();
    idle_cycles = 0;
    while (data_queue.size() > 0 && idle_cycles < STALL_LIMIT) begin
      @(posedge clk);
      idle_cycles = accept ? 0 : idle_cycles + 1;
    end
    check(data_queue.size() == 0, $sformatf(
          "data port stuck: beat start %b ppdu %b tone %0d, enable %b shadow %b pending %b, a priori sent %0d of %0d",
          beat.start,
          beat.ppdu,
          tone,
          ap_enable,
          ap_enable_shadow,
          commit_pending,
          ap_sent,
          ap_stream.size()
          ));
  endtask

  // a ppdu start that switches the enable through a commit made while the port is idle
  task automatic commit_ppdu(input bit enable);
    drain();
    write_shadow(enable);
    write_commit();
    repeat (2) @(posedge clk);
    push_symbol(1'b1);
  endtask

  // The commit completes while the ppdu start waits at the data port (refused for wait cycles, then released after
  // open more cycles), or with wait -1 in the cycle right before the start is first presented. The a priori beats
  // are held back for ap_delay cycles from the commit.
  task automatic commit_at_waiting_start(input bit enable, input int wait_cycles, input int open_cycles,
                                         input int ap_delay);
    drain();
    write_shadow(enable);
    gate_percent = 0;
    gate_forced = 1'b0;
    ap_hold = 1'b1;
    if (enable) add_ap_symbol(AP_GOOD);
    if (wait_cycles < 0) begin
      data_hold = 1'b1;
      push_symbol(1'b1);
      gate_forced = 1'b1;
      @(negedge clk);
      commit_write = 1'b1;
      data_hold = 1'b0;
      @(negedge clk);
      commit_write = 1'b0;
    end else begin
      push_symbol(1'b1);
      do @(negedge clk); while (!data_valid);
      repeat (wait_cycles) @(negedge clk);
      check(data_valid && !tready_r, "ppdu start not waiting at the commit");
      commit_write = 1'b1;
      @(negedge clk);
      commit_write = 1'b0;
      repeat (open_cycles) @(negedge clk);
      gate_forced = 1'b1;
    end
    repeat (ap_delay) @(negedge clk);
    ap_hold = 1'b0;
    drain();
    gate_forced  = 1'b0;
    gate_percent = 100;
  endtask

  // reset between two data beats while both ports carry traffic, the reference restarts at the next beat sent
  task automatic reset_in_traffic();
    repeat ($urandom_range(0, 20)) @(posedge clk);
    while (data_valid || !ap_tvalid) @(posedge clk);
    gate_forced = 1'b1;
    check(ref_errors == dut_errors, $sformatf(
          "framing errors %0d before the reset, expected %0d", dut_errors, ref_errors));
    rst_n <= 1'b0;
    @(posedge clk);
    resets++;
    data_queue.delete();
    repeat (2) @(posedge clk);
    check(!ap_tready, "a priori ready in reset");
    ref_index = ap_sent;
    ref_hunt = 1'b0;
    ref_open = 1'b0;
    ref_zero_rest = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    check(!ap_tready && ap_tvalid, "a priori beat taken in the first cycle after reset, or none presented");
    gate_forced = 1'b0;
  endtask

  bit plan_commit[SYMBOLS];
  bit plan_ppdu  [SYMBOLS];
  bit plan_enable[SYMBOLS];
  int plan_length[SYMBOLS];
  bit plan_cut   [SYMBOLS];

  initial begin
    ap_kind_e kind;
    bit enabled;
    int draw;
    ref_hunt = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // random framing with the enable switched at some ppdu starts, the whole a priori stream written ahead
    enabled = 1'b0;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      draw = $urandom_range(0, 99);
      plan_commit[symbol] = draw < 6 || symbol == 1;
      plan_ppdu[symbol] = draw < 12;
      plan_length[symbol] = draw >= 12 && draw < 20 && !(symbol > 0 && plan_cut[symbol-1]) ?
          $urandom_range(1, TONES - 1) : TONES;
      plan_cut[symbol] = draw >= 16 && plan_length[symbol] < TONES;
      if (plan_commit[symbol]) enabled = symbol == 1 ? 1'b1 : !enabled;
      plan_enable[symbol] = enabled;
      if (enabled) begin
        draw = $urandom_range(0, 99);
        kind = draw < 66 ? AP_GOOD : draw < 73 ? AP_NO_TLAST : draw < 80 ? AP_NO_START : draw < 87 ? AP_SHORT :
            draw < 94 ? AP_LONG : AP_CUT;
        add_ap_symbol(kind);
      end
    end
    // a missing start bit met by a hunt moves every later join one symbol on, so the stream carries spares
    repeat (SYMBOLS / 10) add_ap_symbol(AP_GOOD);
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      if (symbol == SYMBOLS / 2) reset_in_traffic();
      if (plan_commit[symbol]) commit_ppdu(plan_enable[symbol]);
      else push_symbol(plan_ppdu[symbol], plan_length[symbol], !plan_cut[symbol]);
      gate_percent = symbol % 100 < 50 ? 100 : 70;
      while (data_queue.size() > 2 * TONES) @(posedge clk);
    end
    drain();
    repeat (20) @(posedge clk);
    check(ref_errors == dut_errors, $sformatf("framing errors %0d, expected %0d", dut_errors, ref_errors));

    // reset with an empty slice, then a first a priori symbol without its start bit, which costs only itself
    rst_n <= 1'b0;
    @(posedge clk);
    data_queue.delete();
    ap_sent = ap_stream.size();
    repeat (2) @(posedge clk);
    check(!ap_tready && !ap_tvalid, "a priori ready or beat left in reset");
    ref_index = ap_stream.size();
    ref_hunt = 1'b0;
    ref_open = 1'b0;
    ref_zero_rest = 1'b0;
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    draw = dut_errors;
    commit_ppdu(1'b1);
    add_ap_symbol(AP_NO_START);
    push_symbol(1'b0);
    add_ap_symbol(AP_GOOD);
    push_symbol(1'b0);
    add_ap_symbol(AP_GOOD);
    drain();
    check(dut_errors == draw + 1, $sformatf(
          "%0d events for a first a priori symbol without start bit, expected 1", dut_errors - draw));

    // a start after an unfinished symbol whose hunt finds a one-beat symbol raises one error, not two
    push_symbol(1'b0, 3);
    add_ap_symbol(AP_GOOD);
    push_symbol(1'b0);
    add_ap_symbol(AP_SHORT, 1);
    push_symbol(1'b0);
    add_ap_symbol(AP_GOOD);
    commit_ppdu(1'b0);
    drain();
    check(ref_errors == dut_errors, $sformatf("framing errors %0d, expected %0d", dut_errors, ref_errors));

    // commits that complete while the ppdu start waits, or in the cycle before it is presented
    draw = dut_errors;
    count_commits = 1'b1;
    for (int wait_cycles = -1; wait_cycles < 3; wait_cycles++) begin
      for (int ap_delay = 0; ap_delay < 4; ap_delay += 3) begin
        commit_at_waiting_start(1'b1, wait_cycles, wait_cycles + 1, ap_delay);
        push_symbol(1'b0);
        add_ap_symbol(AP_GOOD);
        commit_at_waiting_start(1'b0, wait_cycles, 1, ap_delay);
      end
    end
    count_commits = 1'b0;
    check(dut_errors == draw, $sformatf("%0d framing errors around commits at a waiting start", dut_errors - draw));
    check(commit_joins == 8 && commit_clears == 8, $sformatf(
          "%0d ppdu starts joined and %0d cleared by their commit, expected 8 each", commit_joins, commit_clears));

    gate_percent = 80;
    repeat (20) @(posedge clk);
    check(late_starts > 0 && late_waits > 0, $sformatf(
          "%0d starts inside a symbol taken before their beat, %0d later tones held", late_starts, late_waits));
    check(resets == 1, "reset in traffic not reached");
    check(ref_errors == dut_errors, $sformatf("framing errors %0d, expected %0d", dut_errors, ref_errors));

    $display("%0d tones checked, %0d joined, %0d framing errors, %0d starts taken before their beat", tones_checked,
             joins_seen, dut_errors, late_starts);
    check(tones_checked > SYMBOLS * TONES / 2 && joins_seen > SYMBOLS * TONES / 4, "too few tones or joins");
    wait (&ram_done);
    for (int ram = 0; ram < 3; ram++) begin
      passed += ram_passed[ram];
      failed += ram_failed[ram];
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(10 * CYCLE_LIMIT);
    $display("cycle limit reached");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
