module tb;
  import hsd_pkg::*;

  localparam int L = LATENCY;
  localparam int FRONT_STAGES = INGRESS_DEPTH - 1;
  localparam int PIPE_STAGES = ROTATE_DEPTH + N_LEVEL * LEVEL_DEPTH + LLR_DEPTH;
  localparam int TIMERS = 4;
  localparam int CYCLE_LIMIT = 400000;
  localparam int MAX_SYMBOLS = 60000;
  localparam int SEED = 32'h5eed_0e91;

  // llr port layout from the interface chapter
  localparam int USER_TONE = 0;
  localparam int USER_SYMBOL = 12;
  localparam int USER_USER = 28;
  localparam int USER_LANE_VALID = 60;
  localparam int USER_RU = 64;
  localparam int USER_PPDU = 72;
  localparam int USER_NO_CHANNEL = 73;

  typedef struct {
    int                     id;
    int                     t_accept;
    int                     symbol;
    bit                     first;
    bit                     last;
    bit                     overflow;
    bit                     clipped;
    tone_tag_t              tag;
    logic [LLR_TDATA_W-1:0] data;
    logic [LLR_TKEEP_W-1:0] keep;
    logic [LLR_TUSER_W-1:0] user;
  } record_t;

  typedef struct {
    int t0;
    int deadline;
    bit decided;
    bit timed;
    bit ended;
    int end_cycle;
    int overflow_cycle;
  } symbol_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // upstream and downstream drive
  logic                        source_valid = 1'b0;
  logic                        llr_tready = 1'b1;
  logic      [ DEADLINE_W-1:0] deadline = '0;
  logic                        accept;
  logic                        symbol_start;
  int                          source_id;
  tone_tag_t                   source_tag;

  // dut wiring
  logic                        stall;
  logic                        stall_r;
  logic                        freeze_ingress;
  logic                        freeze_rotate;
  logic      [    N_LEVEL-1:0] freeze_tree;
  logic                        freeze_llr;
  logic                        freeze_egress;
  logic                        tag_out_valid;
  tone_tag_t                   tag_out;
  logic                        deadline_miss;
  logic                        timer_overflow;
  logic                        llr_tvalid;
  logic      [LLR_TDATA_W-1:0] llr_tdata;
  logic      [LLR_TKEEP_W-1:0] llr_tkeep;
  logic      [LLR_TUSER_W-1:0] llr_tuser;
  logic                        llr_tlast;
  logic                        tone_out;
  logic                        saturation;
  logic                        clip;
  logic                        ppdu_tone_out;
  logic                        symbol_first_out;
  logic                        symbol_last_out;
  logic                        data_tready;

  // stand-in ingress data slice, front and boundary
  logic      [ FRONT_STAGES:1] front_valid;
  int                          front_id                   [FRONT_STAGES+1];
  tone_tag_t                   front_tag                  [FRONT_STAGES+1];
  logic                        boundary_valid;
  int                          boundary_id;
  tone_tag_t                   boundary_tag;

  // stand-in rotate, tree and llr stages
  logic      [PIPE_STAGES-1:0] pipe_valid;
  int                          pipe_id                    [   PIPE_STAGES];
  logic      [PIPE_STAGES-1:0] pipe_freeze;
  llr_beat_t                   pipe_beat;

  // bookkeeping
  int                          passed = 0;
  int                          failed = 0;
  int                          cycle = 0;
  int                          stall_cum                  [ CYCLE_LIMIT+2];
  bit                          previous_stall = 1'b0;
  record_t                     expected                   [             $];
  record_t                     current;
  bit                          have_current = 1'b0;
  symbol_t                     symbols                    [   MAX_SYMBOLS];
  int                          symbol_count = 0;
  int                          symbol_base = 0;
  int                          output_symbol_open = -1;
  int                          miss_backlog = 0;
  int                          next_id = 0;
  int                          tones_out = 0;
  int                          misses_seen = 0;
  int                          overflows_seen = 0;
  int                          max_latency_extra = 0;
  int                          directed_b_cycle = -1;
  bit                          last_accepted = 1'b0;
  int                          double_ends = 0;
  int                          double_misses = 0;
  int                          symbol_low = 0;
  int                          directed_b_id = -1;
  bit                          directed_b_seen = 1'b0;
  bit                          monitor_due = 1'b0;

  // source symbol generator
  int                          source_symbol = -1;
  int                          source_index = 0;
  int                          source_length = 0;
  bit                          source_tlast = 1'b0;
  int                          source_valid_percent = 100;
  bit                          source_enabled = 1'b0;

  function automatic logic [31:0] mix(input int value, input int salt);
    logic [31:0] hash;
    hash = 32'(value) * 32'h9E37_79B1 + 32'(salt) * 32'h85EB_CA77;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'hC2B2_AE3D;
    return hash ^ (hash >> 13);
  endfunction

  // what the stand-in llr stage hands over for a tone id
  function automatic llr_beat_t make_beat(input int id);
    llr_beat_t beat;
    for (int index = 0; index < LLR_TKEEP_W; index++) begin
      beat.llr[index*8+:8] = mix(id, index) [7:0];
      beat.keep[index] = mix(id, index + 100) [3:0] != 4'd0;
    end
    beat.overflow = mix(id, 500) [2:0] == 3'd0;
    beat.clipped  = mix(id, 501) [1:0] == 2'd0;
    return beat;
  endfunction

  task automatic check(input bit condition, input string message);
    if (condition) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  assign data_tready = rst_n && !stall_r;
  assign accept = source_valid && data_tready;
  assign symbol_start = accept && (source_index == 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_valid <= '0;
      boundary_valid <= 1'b0;
      pipe_valid <= '0;
    end else begin
      // stage 1 is the data slice, whose tone stays there in the cycle after a stall
      front_valid <= {front_valid[FRONT_STAGES-1:2], front_valid[1] && !stall_r, accept || (front_valid[1] && stall_r)};
      if (!freeze_ingress) boundary_valid <= front_valid[FRONT_STAGES];
      if (!pipe_freeze[0]) pipe_valid[0] <= boundary_valid;
      for (int stage = 1; stage < PIPE_STAGES; stage++) begin
        if (!pipe_freeze[stage]) pipe_valid[stage] <= pipe_valid[stage-1];
      end
    end
    if (accept) begin
      front_id[1]  <= source_id;
      front_tag[1] <= source_tag;
    end
    for (int stage = 2; stage <= FRONT_STAGES; stage++) begin
      front_id[stage]  <= front_id[stage-1];
      front_tag[stage] <= front_tag[stage-1];
    end
    if (!freeze_ingress) begin
      boundary_id  <= front_id[FRONT_STAGES];
      boundary_tag <= front_tag[FRONT_STAGES];
    end
    if (!pipe_freeze[0]) pipe_id[0] <= boundary_id;
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      if (!pipe_freeze[stage]) pipe_id[stage] <= pipe_id[stage-1];
    end
  end

  // each stand-in unit honours its own freeze copy
  always_comb begin
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      if (stage < ROTATE_DEPTH) pipe_freeze[stage] = freeze_rotate;
      else if (stage < ROTATE_DEPTH + N_LEVEL * LEVEL_DEPTH)
        pipe_freeze[stage] = freeze_tree[(stage-ROTATE_DEPTH)/LEVEL_DEPTH];
      else pipe_freeze[stage] = freeze_llr;
    end
  end

  assign pipe_beat = make_beat(pipe_id[PIPE_STAGES-1]);

  hsd_timing u_timing (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_stall           (stall),
      .o_stall_r         (stall_r),
      .o_freeze_ingress  (freeze_ingress),
      .o_freeze_rotate   (freeze_rotate),
      .o_freeze_tree     (freeze_tree),
      .o_freeze_llr      (freeze_llr),
      .o_freeze_egress   (freeze_egress),
      .i_tag_valid       (boundary_valid),
      .i_tag             (boundary_tag),
      .o_tag_valid       (tag_out_valid),
      .o_tag             (tag_out),
      .i_symbol_start    (symbol_start),
      .i_deadline        (deadline),
      .i_symbol_first_out(symbol_first_out),
      .i_symbol_last_out (symbol_last_out),
      .o_deadline_miss   (deadline_miss),
      .o_timer_overflow  (timer_overflow)
  );

  hsd_egress u_egress (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_freeze          (freeze_egress),
      .i_valid           (pipe_valid[PIPE_STAGES-1]),
      .i_beat            (pipe_beat),
      .i_tag_valid       (tag_out_valid),
      .i_tag             (tag_out),
      .o_llr_tvalid      (llr_tvalid),
      .i_llr_tready      (llr_tready),
      .o_llr_tdata       (llr_tdata),
      .o_llr_tkeep       (llr_tkeep),
      .o_llr_tuser       (llr_tuser),
      .o_llr_tlast       (llr_tlast),
      .o_stall           (stall),
      .o_tone_out        (tone_out),
      .o_saturation      (saturation),
      .o_clip            (clip),
      .o_ppdu_tone_out   (ppdu_tone_out),
      .o_symbol_first_out(symbol_first_out),
      .o_symbol_last_out (symbol_last_out)
  );

  // reference record of an accepted beat, from the port rules alone
  function automatic record_t make_record(input int id, input tone_tag_t tag, input int symbol);
    record_t   record;
    llr_beat_t beat;
    beat = make_beat(id);
    record.id = id;
    record.t_accept = cycle;
    record.symbol = symbol;
    record.first = tag.tone == '0;
    record.last = tag.last_tone;
    record.overflow = beat.overflow;
    record.clipped = beat.clipped;
    record.tag = tag;
    for (int lane = 0; lane < N_STREAM; lane++) begin
      for (int position = 0; position < 12; position++) begin
        int index = 12 * lane + position;
        record.keep[index] = beat.keep[index] && tag.lane_valid[lane] && !tag.skip;
        record.data[index*8+:8] = record.keep[index] ? beat.llr[index*8+:8] : 8'h00;
      end
    end
    record.user = '0;
    record.user[USER_TONE+:12] = tag.tone;
    record.user[USER_SYMBOL+:16] = tag.symbol;
    for (int lane = 0; lane < N_STREAM; lane++) record.user[USER_USER+8*lane+:8] = tag.user[lane];
    record.user[USER_LANE_VALID+:4] = tag.lane_valid;
    record.user[USER_RU+:8] = tag.ru_index;
    record.user[USER_PPDU] = tag.ppdu_start;
    record.user[USER_NO_CHANNEL] = tag.no_channel;
    return record;
  endfunction

  // next source beat
  task automatic next_source_beat();
    if (source_symbol < 0 || source_index >= source_length) begin
      int kind;
      kind = $urandom_range(0, 99);
      source_symbol = symbol_count;
      source_index = 0;
      if (kind < 10) begin
        source_length = 1;
        source_tlast  = 1'b1;
      end else if (kind < 20) begin
        source_length = 1;
        source_tlast  = 1'b0;
      end else if (kind < 40) begin
        source_length = $urandom_range(2, 12);
        source_tlast  = 1'b0;
      end else begin
        source_length = $urandom_range(2, 60);
        source_tlast  = 1'b1;
      end
    end
    source_id = next_id;
    source_tag.skip = $urandom_range(0, 7) == 0;
    source_tag.last_tone = source_tlast && (source_index == source_length - 1);
    source_tag.tone = TONE_W'(source_index);
    source_tag.symbol = SYMCNT_W'(source_symbol);
    for (int lane = 0; lane < N_STREAM; lane++) source_tag.user[lane] = 8'($urandom);
    source_tag.lane_valid = 4'($urandom);
    source_tag.ru_index   = 8'($urandom);
    source_tag.ppdu_start = (source_index == 0) && ($urandom_range(0, 3) == 0);
    source_tag.no_channel = $urandom_range(0, 15) == 0;
  endtask

  // forget everything in flight, as the reset does
  task automatic clear_model();
    expected.delete();
    have_current = 1'b0;
    previous_stall = 1'b0;
    miss_backlog = 0;
    output_symbol_open = -1;
    symbol_base = symbol_count;
    symbol_low = symbol_count;
    source_symbol = -1;
    source_index = 0;
  endtask

  task automatic end_symbol(input int symbol, input int at);
    if (symbol >= symbol_base && symbol < symbol_count && !symbols[symbol].ended) begin
      symbols[symbol].ended = 1'b1;
      symbols[symbol].end_cycle = at;
    end
  endtask

  // one cycle of checks, sampled mid-cycle
  task automatic monitor();
    bit accepted;
    bit this_stall;
    int due;
    bit expect_miss;
    bit expect_overflow;

    this_stall = llr_tvalid && !llr_tready;
    stall_cum[cycle+1] = stall_cum[cycle] + int'(this_stall);

    if (!rst_n) begin
      check(!llr_tvalid && !tone_out && !data_tready, "port active in reset");
      previous_stall = 1'b0;
      return;
    end

    // a frozen boundary may only meet an empty slot
    if (freeze_ingress) check(!front_valid[FRONT_STAGES], "valid tone meets a frozen boundary");

    accepted = llr_tvalid && llr_tready;
    if (llr_tvalid && !previous_stall) begin
      if (expected.size() == 0) begin
        check(1'b0, "beat presented with no tone in flight");
        have_current = 1'b0;
      end else begin
        int stalls;
        current = expected.pop_front();
        have_current = 1'b1;
        stalls = stall_cum[cycle] - stall_cum[current.t_accept];
        check(cycle == current.t_accept + L + stalls, $sformatf(
              "tone %0d accepted at %0d presented at %0d, expected %0d (%0d stalls)",
              current.id,
              current.t_accept,
              cycle,
              current.t_accept + L + stalls,
              stalls
              ));
        if (stalls > max_latency_extra) max_latency_extra = stalls;
        check(llr_tdata == current.data && llr_tkeep == current.keep, $sformatf(
              "tone %0d data or keep differ", current.id));
        check(llr_tuser == current.user && llr_tlast == current.last, $sformatf(
              "tone %0d tuser %h or tlast %0b differ, expected %h %0b",
              current.id,
              llr_tuser,
              llr_tlast,
              current.user,
              current.last
              ));
        if (current.id == directed_b_id) begin
          check(cycle == directed_b_cycle, $sformatf("tone B presented at %0d, expected %0d", cycle, directed_b_cycle));
          directed_b_seen = 1'b1;
        end
      end
    end else if (llr_tvalid) begin
      check(
          have_current && llr_tdata == current.data && llr_tkeep == current.keep && llr_tuser == current.user &&
            llr_tlast == current.last,
          "payload changed during a stall");
    end else if (expected.size() != 0) begin
      int stalls;
      stalls = stall_cum[cycle] - stall_cum[expected[0].t_accept];
      if (cycle >= expected[0].t_accept + L + stalls) begin
        check(1'b0, $sformatf("tone %0d accepted at %0d missing at %0d", expected[0].id, expected[0].t_accept, cycle));
        void'(expected.pop_front());
      end
    end

    // events
    if (accepted || tone_out || saturation || clip || ppdu_tone_out || symbol_first_out || symbol_last_out) begin
      check(tone_out == accepted, "tone event differs from the handshake");
      check(
          have_current && saturation == (accepted && current.overflow) && clip == (accepted && current.clipped) &&
            ppdu_tone_out == (accepted && current.tag.ppdu_start) &&
            symbol_first_out == (accepted && current.first) &&
            symbol_last_out == (accepted && current.last),
          "beat events differ");
    end

    // symbol ends, a cut symbol ends at its successor's first beat
    if (accepted && have_current) begin
      tones_out++;
      if (current.first && current.last && current.symbol > symbol_base && !symbols[current.symbol-1].ended)
        double_ends++;
      if (current.first && current.symbol > 0) end_symbol(current.symbol - 1, cycle);
      if (current.last) end_symbol(current.symbol, cycle);
    end

    // retire symbols that can raise nothing more
    while (symbol_low < symbol_count && symbols[symbol_low].decided && cycle > symbols[symbol_low].overflow_cycle &&
           (!symbols[symbol_low].timed || (symbols[symbol_low].ended && symbols[symbol_low].end_cycle < cycle - 1 &&
             cycle > symbols[symbol_low].t0 + symbols[symbol_low].deadline + 2)))
      symbol_low++;

    // timer claim, one cycle after the first beat
    for (
        int symbol = (symbol_count > symbol_low + 2 ? symbol_count - 2 : symbol_low); symbol < symbol_count; symbol++
    ) begin
      if (!symbols[symbol].decided && symbols[symbol].t0 == cycle - 1) begin
        symbols[symbol].decided  = 1'b1;
        symbols[symbol].deadline = int'(deadline);
        if (deadline != 0) begin
          int busy;
          busy = 0;
          for (int older = symbol_low; older < symbol; older++) begin
            if (symbols[older].timed && !(symbols[older].ended && symbols[older].end_cycle <= cycle - 1)) busy++;
          end
          if (busy >= TIMERS) symbols[symbol].overflow_cycle = cycle + 1;
          else symbols[symbol].timed = 1'b1;
        end
      end
    end

    // expected miss and overflow events
    due = 0;
    expect_overflow = 1'b0;
    for (int symbol = symbol_low; symbol < symbol_count; symbol++) begin
      if (symbols[symbol].timed && symbols[symbol].t0 + symbols[symbol].deadline + 2 == cycle &&
          !(symbols[symbol].ended && symbols[symbol].end_cycle <= symbols[symbol].t0 + symbols[symbol].deadline))
        due++;
      if (symbols[symbol].overflow_cycle == cycle) expect_overflow = 1'b1;
    end
    if (due > 1) double_misses++;
    expect_miss  = (miss_backlog + due) > 0;
    miss_backlog = miss_backlog + due - int'(expect_miss);
    if (expect_miss || deadline_miss) begin
      check(deadline_miss == expect_miss, $sformatf("deadline miss %0b, expected %0b", deadline_miss, expect_miss));
      if (deadline_miss) misses_seen++;
    end
    if (expect_overflow || timer_overflow) begin
      check(timer_overflow == expect_overflow, $sformatf(
            "timer overflow %0b, expected %0b", timer_overflow, expect_overflow));
      if (timer_overflow) overflows_seen++;
    end

    previous_stall = this_stall;
  endtask

  // The checks run in a process of their own, so the simulator compiles them once instead of at every call of
  // step. A step sets monitor_due before the falling edge.
  always @(negedge clk) begin
    if (monitor_due) begin
      monitor_due = 1'b0;
      monitor();
    end
  end

  // drive the next cycle, then check it
  task automatic step();
    bit accepted_now;
    if (source_enabled && !source_valid) begin
      if ($urandom_range(1, 100) <= source_valid_percent) begin
        next_source_beat();
        source_valid = 1'b1;
      end
    end
    #1;
    accepted_now = accept;
    if (accepted_now) begin
      if (source_index == 0) begin
        symbols[symbol_count] = '{
            t0: cycle,
            deadline: 0,
            decided: 0,
            timed: 0,
            ended: 0,
            end_cycle: 0,
            overflow_cycle: -1
        };
        symbol_count++;
      end
      expected.push_back(make_record(source_id, source_tag, source_symbol));
      next_id++;
    end
    monitor_due = 1'b1;
    @(negedge clk);
    @(posedge clk);
    #1;
    last_accepted = accepted_now;
    if (accepted_now) begin
      source_valid = 1'b0;
      source_index++;
    end
    cycle++;
    if (cycle >= CYCLE_LIMIT) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  endtask

  task automatic run(input int cycles, input int ready_mode, input int ready_percent);
    int hold;
    hold = 0;
    for (int index = 0; index < cycles; index++) begin
      case (ready_mode)
        0: llr_tready = 1'b1;
        1: llr_tready = $urandom_range(1, 100) <= ready_percent;
        2: llr_tready = $urandom_range(1, 100) > ready_percent;
        default: begin
          if (hold > 0) begin
            hold--;
            llr_tready = 1'b0;
          end else if ($urandom_range(1, 1000) <= ready_percent) begin
            hold = $urandom_range(20, 120);
            llr_tready = 1'b0;
          end else llr_tready = 1'b1;
        end
      endcase
      step();
    end
  endtask

  task automatic drain();
    int waited;
    source_enabled = 1'b0;
    llr_tready = 1'b1;
    waited = 0;
    while ((source_valid || expected.size() != 0) && waited < 4 * L) begin
      step();
      waited++;
    end
    for (int index = 0; index < 8; index++) step();
    check(expected.size() == 0 && !source_valid, "tones left in flight after draining");
  endtask

  // one tone, nothing else in flight
  task automatic send_one(input bit tlast);
    source_symbol = -1;
    next_source_beat();
    source_length = 1;
    source_tlast = tlast;
    source_tag.last_tone = tlast;
    source_valid = 1'b1;
  endtask

  initial begin
    void'($urandom(SEED));
    stall_cum[0] = 0;
    llr_tready = 1'b0;
    source_tag = '0;
    source_id = 0;

    // reset from a random state
    repeat (2) @(posedge clk);
    #1;
    for (int index = 0; index < 6; index++) step();
    rst_n = 1'b1;
    clear_model();

    // tone a at 0, tone b at 2, one stall on a: b leaves one cycle late
    begin
      int a_cycle;
      llr_tready = 1'b1;
      send_one(1'b1);
      a_cycle = cycle;
      step();
      step();
      send_one(1'b1);
      directed_b_id = next_id;
      directed_b_cycle = cycle + L + 1;
      while (cycle < a_cycle + L) step();
      llr_tready = 1'b0;
      step();
      llr_tready = 1'b1;
      drain();
      check(directed_b_seen, "tone b never seen");
    end

    // two symbols whose deadlines pass in one cycle
    begin
      deadline   = 16'(L / 2 + 1);
      llr_tready = 1'b1;
      send_one(1'b1);
      step();
      deadline = 16'(L / 2);
      send_one(1'b1);
      step();
      deadline = 16'(L / 2 - 1);
      step();
      drain();
    end

    // open traffic, no backpressure
    source_enabled = 1'b1;
    source_valid_percent = 100;
    deadline = 16'(L + 30);
    run(3000, 0, 100);

    // random backpressure and gaps
    source_valid_percent = 70;
    run(6000, 1, 60);

    // single-cycle stalls
    source_valid_percent = 90;
    deadline = 16'(L + 8);
    run(6000, 2, 4);

    // long stalls
    source_valid_percent = 85;
    deadline = 16'(L + 200);
    run(8000, 3, 15);

    // deadlines changing every cycle, many short symbols
    for (int index = 0; index < 6000; index++) begin
      deadline   = ($urandom_range(0, 5) == 0) ? '0 : 16'($urandom_range(L - 20, L + 40));
      llr_tready = $urandom_range(0, 9) != 0;
      step();
    end

    // stalls and an idle receiver, tready low with no beat
    drain();
    llr_tready = 1'b0;
    for (int index = 0; index < 40; index++) step();
    source_enabled = 1'b1;
    run(4000, 1, 30);

    // reset in mid-traffic with a stall pending, then a beat in the first cycle after
    for (int round = 0; round < 3; round++) begin
      run(500 + 200 * round, 1, 50);
      rst_n = 1'b0;
      source_enabled = 1'b0;
      source_valid = 1'b0;
      llr_tready = 1'b0;
      step();
      clear_model();
      for (int index = 0; index < 3; index++) begin
        step();
        clear_model();
      end
      rst_n = 1'b1;
      source_enabled = 1'b1;
      source_valid_percent = 100;
      llr_tready = 1'b1;
      step();
      check(last_accepted, "no beat accepted in the first cycle after reset");
      run(1500, 2, 10);
    end

    drain();

    $display("tones out %0d, misses %0d, overflows %0d, most stall cycles in one lifetime %0d", tones_out, misses_seen,
             overflows_seen, max_latency_extra);
    $display("two symbol ends in one cycle %0d, two deadlines in one cycle %0d", double_ends, double_misses);
    check(double_ends > 0, "two symbol ends in one cycle never exercised");
    check(double_misses > 0, "two deadlines passing in one cycle never exercised");
    check(tones_out > 10000, "too few tones");
    check(misses_seen > 10, "deadline misses never exercised");
    check(overflows_seen > 5, "timer overflow never exercised");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "egress testbench failed");
    $finish;
  end

endmodule
