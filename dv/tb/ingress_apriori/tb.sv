module tb;
  import hsd_pkg::*;

  localparam int TONES = 8;
  localparam int STALL_LIMIT = 20000;
  localparam int CYCLE_LIMIT = 3000000;
  localparam int QUEUE_AHEAD = 16;
  localparam int RANDOM_CASES = 4;
  localparam int RANDOM_PPDUS = 48;
  localparam int DIRECTED_CASES = 46;
  localparam int COUNT_W = $clog2(TONES / 2 + 1);
  localparam int WAIT_UNIT = 1024;

  typedef struct {
    int ppdu;
    int symbol;
    int tone;
  } tag_t;

  typedef enum int {
    C_NONE,
    C_IDLE,
    C_PRESENT,
    C_WAITING,
    C_SAME,
    C_TIMEOUT,
    C_HEAD
  } commit_e;

  // a data beat carries the ppdu and symbol fields of its symbol on every beat
  typedef struct {
    bit      start;
    bit      ppdu;
    bit      last;
    int      ppdu_number;
    int      symbol_number;
    int      id;
    commit_e commit;
    bit      enable;
    int      wait_cycles;
    int      ap_wait;
  } data_beat_t;

  typedef struct {
    tag_t                  tag;
    bit                    last;
    logic [AP_TDATA_W-1:0] data;
    logic [AP_TKEEP_W-1:0] keep;
    int                    id;
    int                    arms;
    int                    accepted;
  } ap_beat_t;

  // a tone in the data slice, with the tag and bank the port gave it
  typedef struct {
    data_beat_t beat;
    tag_t       tag;
    bit         bank;
    int         accepted;
  } tone_t;

  // ap_id is the joined beat, ZERO for zero bytes and OUTSIDE for a beat outside any symbol
  typedef struct {
    int data_id;
    int ap_id;
    bit raised;
  } outcome_t;

  localparam int ZERO = -1;
  localparam int OUTSIDE = -2;

  // the data side as the pairing rules describe it: the open symbol's fields, its next tone, and the current ppdu
  typedef struct {
    int current;
    int ppdu;
    int symbol;
    int tone;
    bit open;
    bit mistaken;
  } side_t;

  // the last beat to leave the slice
  typedef struct {
    bit   valid;
    bit   last;
    tag_t tag;
    int   accepted;
  } left_t;

  typedef enum int {
    T_EARLY,
    T_LEVEL,
    T_LATE
  } timing_e;

  typedef enum int {
    D_FULL,
    D_NO_TLAST,
    D_EARLY_TLAST,
    D_NO_START,
    D_STRAY,
    D_STRAY_PPDU,
    D_SHORT
  } data_kind_e;

  typedef enum int {
    A_GOOD,
    A_NONE,
    A_SHORT,
    A_LOST,
    A_REPEAT,
    A_EARLIER,
    A_SWAP,
    A_LONG,
    A_PASSED
  } ap_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // register stand-in
  logic ap_enable = 1'b0;
  logic ap_enable_shadow = 1'b0;
  logic commit_pending = 1'b0;
  logic commit_write = 1'b0;
  logic shadow_write = 1'b0;
  logic shadow_value = 1'b0;
  logic [AP_WAIT_W-1:0] ap_wait = '0;
  logic [AP_WAIT_W-1:0] ap_wait_shadow = '0;
  logic [AP_WAIT_W-1:0] shadow_wait_value = '0;
  logic arm;
  logic arm_alone = 1'b0;
  logic commit_applied;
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
  int ap_sent = 0;
  int ap_gap_percent = 0;
  int ap_pause_percent = 0;
  int ap_pause_left = 0;

  // A beat goes out only once the port has been armed as often as it asks, because a host stops its source
  // before it arms the port. One chosen beat can also wait until the data beat has waited that long.
  int arms_seen = 0;
  int ap_release_id = -1;
  int ap_release_wait = 0;
  bit ap_released;
  int stall_id = -1;
  int stall_cycles = 0;
  int arm_at_wait = -1;

  // a source that keeps the seven-ppdu window holds beats from ap_hold_id on until that many ppdu starts are in
  int ap_hold_id = -1;
  int ap_hold_starts = 0;
  int ppdu_starts = 0;
  bit ap_held;

  // data source
  data_beat_t data_queue[$];
  logic data_valid = 1'b0;
  data_beat_t beat = '{
      start: 1'b0,
      ppdu: 1'b0,
      last: 1'b0,
      ppdu_number: 0,
      symbol_number: 0,
      id: -1,
      commit: C_NONE,
      enable: 1'b0,
      wait_cycles: 0,
      ap_wait: 0
  };
  bit data_hold = 1'b0;
  bit data_forced = 1'b0;
  int data_gap_percent = 0;
  logic data_tready;
  logic [DATA_TUSER_W-1:0] data_tuser;
  logic [DATA_TDATA_W-1:0] data_tdata;
  logic accept;
  bit sources_off = 1'b1;

  // Output stalls and the backlog term, both from registers of this testbench. The backlog term stands in for
  // every other reason of the data port to refuse a beat.
  logic stall = 1'b0;
  logic stall_r = 1'b0;
  logic [FREEZE_DELAY-1:0] freeze_line = '0;
  logic backlog_next = 1'b0;
  logic write_backlog = 1'b0;
  bit gate_block = 1'b0;
  int gate_percent = 100;
  int stall_permille = 0;

  // The channel store as the data side sees it: both banks hold a whole set, so every tone has channel and every
  // ppdu start swaps. The testbench follows the active bank to check the claim hold.
  logic active_bank = 1'b0;
  logic active_next;
  logic hold;
  logic read_enable;
  bit [1:0] read_line;
  logic swap_request;
  logic swap_accept;

  // outputs of the data side
  logic ap_write;
  logic [AP_SLOT_W-1:0] ap_write_slot;
  logic [AP_TDATA_W-1:0] ap_write_data;
  logic framing_error;
  logic time_out_seen;
  logic flushing;
  logic symbol_start_seen;
  logic ppdu_start_seen;
  logic swap_event_seen;

  // references: the pairing side follows the tones that leave, the port side the beats accepted
  side_t side;
  side_t port_side;
  tone_t data_slice[$];
  bit expected_data_ready;
  bit write_expected;
  logic [AP_TDATA_W-1:0] write_bytes_expected;
  int write_slot_expected;
  int slot_count;
  int head_id;
  int head_since;
  bit head_decided_seen;
  bit head_need_first;
  bit head_need_changed;
  int head_timeout_cycle;
  ap_beat_t slice_model[$];
  left_t left_model;
  bit cycle_event_done;
  bit expected_ap_ready;
  int order_index;
  left_t order_left;
  bit order_event_done;
  outcome_t outcomes[$];
  outcome_t first_outcomes[$];

  // flushing, the flushed ppdu and the wait count, and the cycles the data beat at the port has waited
  bit ref_flushing;
  bit ref_arming;
  bit ref_flushed_ppdu;
  int ref_wait_count;
  int ref_timed_out_id;
  int run_timeout_pushes;
  int run_arm_waits;
  int total_timeout_pushes;
  int total_arm_waits;
  int wait_run;
  int timeout_waits[$];
  int run_timeouts;
  int run_arm_timeouts;

  // Random output stalls go only with plans whose outcome cannot depend on them. A case that times a beat to the
  // cycle of a time-out clears this.
  bit stalls_allowed = 1'b1;

  // full-rate run, and the cycles in which the rules of a one-cycle decision were seen
  bit full_rate_run;
  int last_start_accept;
  int last_leave;
  int run_start_refusals;
  int latency_checks;
  int total_drop_joins;
  int total_double_drops;
  int total_drop_zeros;
  int total_stall_before_ap;
  int total_tail_holds;
  int total_marked_waits;

  int passed;
  int failed;
  int cycle;
  int run_events;
  int run_joins;
  int run_drops;
  int total_tones;
  int total_joins;
  int total_events;
  int total_drops;
  int cases_run;

  // scenario under construction
  data_beat_t plan_data[$];
  ap_beat_t plan_ap[$];
  int host_ppdu;
  int host_symbol;
  bit host_enable;
  bit host_tlast;
  int ppdu_first_beat;
  bit ppdu_first;
  commit_e ppdu_commit;
  bit ppdu_enable;
  int ppdu_wait;
  int next_data_id;
  int next_ap_id;
  int stale_first;
  int stale_last;
  int pause_index;
  int host_arm_hold;
  int ppdu_ap_wait;
  int release_data_id;
  bit commit_with_stale;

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

  hsd_ingress_data #(
      .TONE_COUNT(TONES)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_data_tvalid          (data_valid),
      .o_data_tready          (data_tready),
      .i_data_tdata           (data_tdata),
      .i_data_tuser           (data_tuser),
      .i_data_tlast           (beat.last),
      .i_ap_tvalid            (ap_tvalid),
      .o_ap_tready            (ap_tready),
      .i_ap_tdata             (ap_tdata),
      .i_ap_tkeep             (ap_tkeep),
      .i_ap_tuser             (ap_tuser),
      .i_ap_tlast             (ap_tlast),
      .i_stall                (stall),
      .i_stall_r              (stall_r),
      .i_freeze               (freeze_line[FREEZE_DELAY-1]),
      .i_active_bank          (active_bank),
      .i_bank_live            (2'b11),
      .i_pairs_written        ({2{COUNT_W'(TONES / 2)}}),
      .i_write_backlog        (write_backlog),
      .i_active_next          (active_next),
      .i_live_next            (2'b11),
      .i_pairs_next           ({2{COUNT_W'(TONES / 2)}}),
      .i_backlog_next         (backlog_next),
      .o_hold                 (hold),
      .o_swap_request         (swap_request),
      .o_swap_accept          (swap_accept),
      .o_read_enable          (read_enable),
      .o_read_bank            (),
      .o_read_pair            (),
      .o_read_enable_next     (),
      .o_read_bank_next       (),
      .o_read_pair_next       (),
      .o_result_take          (),
      .o_result_odd           (),
      .i_record               ('0),
      .o_ru_read_enable       (),
      .o_ru_read_address      (),
      .i_ru_read_data         ('0),
      .i_ru_head              ('0),
      .i_ru_copy_valid        (1'b0),
      .i_gain                 ('0),
      .i_clip                 ('0),
      .i_ap_enable            (ap_enable),
      .i_ap_enable_shadow     (ap_enable_shadow),
      .i_ap_gain              ('0),
      .i_commit_pending       (commit_pending),
      .i_ap_enable_next       (ap_enable_next),
      .i_ap_enable_shadow_next(ap_enable_shadow_next),
      .i_commit_pending_next  (commit_pending_next),
      .i_ap_wait              (ap_wait),
      .i_ap_wait_shadow       (ap_wait_shadow),
      .i_ap_arm               (arm),
      .o_ap_flushing          (flushing),
      .o_symbol_start         (symbol_start_seen),
      .o_ppdu_start_accept    (ppdu_start_seen),
      .o_swap_event           (swap_event_seen),
      .o_framing_error        (),
      .o_missing_channel      (),
      .o_ap_framing_error     (framing_error),
      .o_ap_time_out          (time_out_seen),
      .o_ap_write             (ap_write),
      .o_ap_write_slot        (ap_write_slot),
      .o_ap_write_data        (ap_write_data),
      .o_job_valid            (),
      .o_job                  (),
      .o_tag                  ()
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // tag order: ppdu fields 1 to 7 ahead are later, 8 to 15 ahead earlier
  function automatic int ppdu_order(input int ppdu, input int other);
    int ahead;
    ahead = (ppdu - other + 16) % 16;
    if (ahead == 0) return 0;
    return ahead < 8 ? 1 : -1;
  endfunction

  function automatic int tag_order(input tag_t tag, input tag_t other);
    if (tag.ppdu != other.ppdu) return ppdu_order(tag.ppdu, other.ppdu);
    if (tag.symbol != other.symbol) return tag.symbol > other.symbol ? 1 : -1;
    if (tag.tone != other.tone) return tag.tone > other.tone ? 1 : -1;
    return 0;
  endfunction

  function automatic bit same_outcome(input outcome_t outcome, input outcome_t other);
    return outcome.data_id == other.data_id && outcome.ap_id == other.ap_id && outcome.raised == other.raised;
  endfunction

  // beats outside a symbol give their outcome when taken and tones when they leave, so the lists go by data beat
  function automatic bit same_outcomes(input outcome_t list[$], input outcome_t other[$]);
    outcome_t sorted[$];
    outcome_t other_sorted[$];
    if (list.size() != other.size()) return 1'b0;
    sorted = list;
    other_sorted = other;
    sorted.sort(entry) with (entry.data_id);
    other_sorted.sort(entry) with (entry.data_id);
    foreach (sorted[index]) if (!same_outcome(sorted[index], other_sorted[index])) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string tag_text(input tag_t tag);
    return $sformatf("%0d.%0d.%0d", tag.ppdu, tag.symbol, tag.tone);
  endfunction

  function automatic tag_t make_tag(input int ppdu, input int symbol, input int tone);
    return '{ppdu: (ppdu + 16) % 16, symbol: symbol % 65536, tone: tone};
  endfunction

  function automatic logic [AP_TUSER_W-1:0] tuser_of(input tag_t tag);
    logic [AP_TUSER_W-1:0] value;
    value = '0;
    value[AU_TONE+:TONE_W] = TONE_W'(tag.tone);
    value[AU_SYMBOL+:SYMCNT_W] = SYMCNT_W'(tag.symbol);
    value[AU_PPDU+:PPDU_NUM_W] = PPDU_NUM_W'(tag.ppdu);
    return value;
  endfunction

  function automatic logic [AP_TDATA_W-1:0] masked(input ap_beat_t ap_beat);
    logic [AP_TDATA_W-1:0] value;
    for (int lane_byte = 0; lane_byte < AP_TKEEP_W; lane_byte++) begin
      value[8*lane_byte+:8] = ap_beat.keep[lane_byte] ? ap_beat.data[8*lane_byte+:8] : 8'd0;
    end
    return value;
  endfunction

  // AP_WAIT 0 sets no limit, n from 1 to 15 a limit of 2^(n + 9) cycles
  function automatic int wait_limit(input int code);
    return code == 0 ? 0 : 1 << (code + 9);
  endfunction

  // heads of an earlier ppdu, and of the current one while it is flushed, are dropped as old
  function automatic bit old_head(input tag_t head_tag, input int current, input bit ppdu_flushed);
    return ppdu_order(head_tag.ppdu, current) < 0 || (ppdu_flushed && head_tag.ppdu == current);
  endfunction

  // data side rules
  function automatic side_t side_reset();
    return '{current: 0, ppdu: 0, symbol: 0, tone: 0, open: 1'b0, mistaken: 1'b0};
  endfunction

  function automatic bit belongs(input side_t state, input data_beat_t data_beat);
    return data_beat.start || state.open;
  endfunction

  // the first tone of a cut-in symbol, and every tone of one whose fields are not above the symbol it cuts
  function automatic bit zero_unlooked(input side_t state, input data_beat_t data_beat);
    return data_beat.start ? state.open : state.open && state.mistaken;
  endfunction

  function automatic tag_t tag_of(input side_t state, input data_beat_t data_beat);
    if (data_beat.start) return make_tag(data_beat.ppdu_number, data_beat.symbol_number, 0);
    return make_tag(state.ppdu, state.symbol, state.tone);
  endfunction

  function automatic bit applying_enable(input data_beat_t data_beat, input bit enable, input bit shadow,
                                         input bit pending);
    return (data_beat.start && data_beat.ppdu && pending) ? shadow : enable;
  endfunction

  // a beat of a flushed ppdu takes zero bytes without the slice, the first ppdu start after the flush excepted
  function automatic bit flushed_of(input data_beat_t data_beat, input bit port_flushing, input bit ppdu_flushed);
    return port_flushing || (ppdu_flushed && !(data_beat.start && data_beat.ppdu));
  endfunction

  function automatic bit needs(input side_t state, input data_beat_t data_beat, input bit enable, input bit shadow,
                               input bit pending, input bit port_flushing, input bit ppdu_flushed);
    return belongs(state, data_beat) && !zero_unlooked(state, data_beat) &&
        applying_enable(data_beat, enable, shadow, pending) && !flushed_of(data_beat, port_flushing, ppdu_flushed);
  endfunction

  function automatic side_t side_after(input side_t state, input data_beat_t data_beat);
    side_t after;
    int position;
    after = state;
    if (data_beat.start) begin
      after.mistaken = state.open && tag_order(make_tag(data_beat.ppdu_number, data_beat.symbol_number, 0),
                                               make_tag(state.ppdu, state.symbol, 0)) <= 0;
      after.current = data_beat.ppdu_number;
      after.ppdu = data_beat.ppdu_number;
      after.symbol = data_beat.symbol_number;
      after.open = 1'b1;
      after.tone = 0;
    end
    if (after.open) begin
      position   = after.tone;
      after.tone = position + 1;
      if (data_beat.last || position == TONES - 1) begin
        after.open = 1'b0;
        after.mistaken = 1'b0;
      end
    end
    return after;
  endfunction

  // an empty slice decides a beat after the tlast of its ppdu, when that last beat lies below it
  function automatic bit ended_below(input left_t left, input tag_t tag);
    return left.valid && left.last && left.tag.ppdu == tag.ppdu && tag_order(left.tag, tag) < 0;
  endfunction

  // order-only reference: outcome of an accepted beat from the order of the two streams alone
  function automatic outcome_t order_outcome(input data_beat_t data_beat, input bit enable, input bit flushed);
    outcome_t outcome;
    tag_t tag;
    outcome = '{data_id: data_beat.id, ap_id: OUTSIDE, raised: 1'b0};
    if (!belongs(side, data_beat)) return outcome;
    outcome.ap_id = ZERO;

    // Beats of ppdus before the one a start makes current go whatever the enable, as no later beat can join them.
    // Beats that the source still holds back for the window are not presented yet and stay.
    if (data_beat.start) begin
      order_event_done = 1'b0;
      while (order_index < ap_stream.size() && ppdu_order(
          ap_stream[order_index].tag.ppdu, data_beat.ppdu_number
      ) < 0 && !(ap_hold_id >= 0 && ap_stream[order_index].id >= ap_hold_id &&
                 ppdu_starts + int'(data_beat.ppdu) < ap_hold_starts)) begin
        order_left = '{
            valid: 1'b1,
            last: ap_stream[order_index].last,
            tag: ap_stream[order_index].tag,
            accepted: 0
        };
        order_index++;
      end
    end
    if (enable && !zero_unlooked(side, data_beat) && !flushed) begin
      tag = tag_of(side, data_beat);
      while (order_index < ap_stream.size() && (ppdu_order(
          ap_stream[order_index].tag.ppdu, side.current
      ) < 0 || tag_order(
          ap_stream[order_index].tag, tag
      ) < 0)) begin
        order_left = '{
            valid: 1'b1,
            last: ap_stream[order_index].last,
            tag: ap_stream[order_index].tag,
            accepted: 0
        };
        order_index++;
      end
      if (order_index < ap_stream.size() && tag_order(ap_stream[order_index].tag, tag) == 0) begin
        outcome.ap_id = ap_stream[order_index].id;
        order_left = '{
            valid: 1'b1,
            last: ap_stream[order_index].last,
            tag: ap_stream[order_index].tag,
            accepted: 0
        };
        order_index++;
      end else if (order_index >= ap_stream.size() && !ended_below(order_left, tag)) begin
        check(1'b0, $sformatf("order reference ran out of a priori beats at %s", tag_text(tag)));
      end
    end
    outcome.raised = enable && outcome.ap_id == ZERO && !order_event_done;
    if (outcome.raised) order_event_done = 1'b1;
    return outcome;
  endfunction

  // data port stand-in
  always_comb begin
    data_tuser = '0;
    data_tuser[DU_START] = beat.start;
    data_tuser[DU_MARK] = beat.start && beat.ppdu;
    data_tuser[DU_PPDU] = beat.start && beat.ppdu;
    data_tuser[DU_SYMBOL+:SYMCNT_W] = SYMCNT_W'(beat.symbol_number);
    data_tuser[DU_PPDU_NUM+:PPDU_NUM_W] = PPDU_NUM_W'(beat.ppdu_number);
  end

  assign data_tdata = DATA_TDATA_W'(beat.id);
  assign accept = data_valid && data_tready;
  assign active_next = swap_accept ? !active_bank : active_bank;

  // the host sets AP_ARM beside every COMMIT it writes, and also writes it alone
  assign arm = (commit_write && !commit_pending) || arm_alone;

  // Register values after this cycle, as the register block gives them. The commit follows the data side's own
  // ppdu-start event, which the cycle reference checks against the tone it expects to leave.
  assign commit_applied = ppdu_start_seen && commit_pending;
  assign commit_pending_next = (commit_write && !commit_pending) || (commit_pending && !commit_applied);
  assign ap_enable_next = commit_applied ? ap_enable_shadow : ap_enable;
  assign ap_enable_shadow_next = (shadow_write && !commit_pending) ? shadow_value : ap_enable_shadow;

  always @(posedge clk) begin
    bit enable;
    bit need;
    bit head_valid;
    bit timed_out;
    bit flushed;
    bit stay_valid;
    bit slice_decides;
    bit decided;
    bit leave;
    bit joined;
    bit zero_bytes;
    bit expected_event;
    bit expected_hold;
    bit wait_step;
    bit time_out;
    bit flushing_after;
    bit flushed_ppdu_after;
    bit armed;
    bit flush_end;
    bit pushed;
    bit more;
    bit commit_apply;
    bit belongs_port;
    bit swap_expected;
    int drops;
    int limit;
    int expected_decided;
    int new_head;
    tag_t tag;
    left_t left_after;
    tone_t head;
    ap_beat_t stay;
    ap_beat_t entry;
    outcome_t expected;
    outcome_t seen;
    cycle++;
    if (!rst_n) begin
      commit_pending <= 1'b0;
      ap_enable <= 1'b0;
      ap_enable_shadow <= 1'b0;
      side = side_reset();
      port_side = side_reset();
      data_slice.delete();
      slice_model.delete();
      left_model = '{valid: 1'b0, last: 1'b0, tag: make_tag(0, 0, 0), accepted: 0};
      cycle_event_done = 1'b0;
      order_event_done = 1'b0;
      order_index = ap_sent;
      order_left = left_model;
      expected_ap_ready = 1'b1;
      expected_data_ready = 1'b1;
      write_expected = 1'b0;
      slot_count = 0;
      head_id = -1;
      ap_wait <= '0;
      ap_wait_shadow <= '0;
      ref_flushing = 1'b1;
      ref_arming = 1'b0;
      ref_flushed_ppdu = 1'b0;
      ref_wait_count = 0;
      ref_timed_out_id = -1;
      wait_run = 0;
      arms_seen = 0;
      arm_alone <= 1'b0;
      stall <= 1'b0;
      stall_r <= 1'b0;
      freeze_line <= '0;
      backlog_next <= 1'b0;
      write_backlog <= 1'b0;
      active_bank <= 1'b0;
      read_line = '0;
      if (sources_off) begin
        data_valid <= 1'b0;
        ap_tvalid  <= 1'b0;
      end
    end else begin
      head_valid = data_slice.size() > 0;
      if (head_valid) head = data_slice[0];
      timed_out = head_valid && head.beat.id == ref_timed_out_id;
      enable = head_valid && applying_enable(head.beat, ap_enable, ap_enable_shadow, commit_pending);
      flushed = head_valid && (flushed_of(head.beat, ref_flushing, ref_flushed_ppdu) || timed_out);
      need = head_valid && !timed_out &&
          needs(side, head.beat, ap_enable, ap_enable_shadow, commit_pending, ref_flushing, ref_flushed_ppdu);
      tag = head_valid ? tag_of(side, head.beat) : make_tag(0, 0, 0);
      if (head_valid) begin
        check(tag_order(tag, head.tag) == 0, $sformatf(
              "head %s took tag %s at the port", tag_text(tag), tag_text(head.tag)));
      end

      // ports and flags of this cycle
      check(ap_tready === expected_ap_ready, $sformatf("a priori ready %b, expected %b", ap_tready, expected_ap_ready));
      check(!$isunknown({framing_error, time_out_seen, flushing, ap_write, hold}), "unknown event, flush or write");
      check(flushing === ref_flushing, $sformatf("flushing %b, expected %b", flushing, ref_flushing));
      check(ap_write === write_expected, $sformatf("a priori write %b, expected %b", ap_write, write_expected));
      if (write_expected) begin
        check(ap_write_data === write_bytes_expected, $sformatf(
              "bytes %h of the tone that left, expected %h", ap_write_data[31:0], write_bytes_expected[31:0]));
        check(ap_write_slot == AP_SLOT_W'(write_slot_expected), $sformatf(
              "slot %0d, expected %0d", ap_write_slot, write_slot_expected));
      end
      check(slice_model.size() <= 2 && data_slice.size() <= 1,
            "a priori slice above two beats or data slice above one");

      // claims wait while a tone in the data slice has a bank that a later swap made non-active
      expected_hold = 1'b0;
      foreach (data_slice[index]) if (data_slice[index].bank != active_bank) expected_hold = 1'b1;
      if (expected_hold) total_tail_holds++;
      if (data_valid && !accept && beat.start && beat.ppdu) begin
        expected_hold = 1'b1;
        total_marked_waits++;
      end
      check(hold === expected_hold, $sformatf("claim hold %b, expected %b", hold, expected_hold));
      swap_expected = accept && beat.start && beat.ppdu;
      check(swap_accept === swap_expected, $sformatf("swap %b, expected %b", swap_accept, swap_expected));

      // every even tone reads its pair two cycles after it leaves, since every tone has channel
      check(read_enable === read_line[1], $sformatf("pair read %b, expected %b", read_enable, read_line[1]));

      // both entries of the a priori slice against the head, in order
      left_after = left_model;
      drops = 0;
      stay_valid = 1'b0;
      for (int index = 0; index < slice_model.size(); index++) begin
        if (old_head(
                slice_model[index].tag, side.current, ref_flushed_ppdu
            ) || (need && tag_order(
                slice_model[index].tag, tag
            ) < 0)) begin
          drops++;
          left_after = '{
              valid: 1'b1,
              last: slice_model[index].last,
              tag: slice_model[index].tag,
              accepted: slice_model[index].accepted
          };
        end else begin
          stay_valid = 1'b1;
          stay = slice_model[index];
          break;
        end
      end
      slice_decides = stay_valid || ended_below(left_after, tag);
      decided = head_valid && (!need || slice_decides);
      leave = decided && !stall_r;

      // a beat is taken only while the head of this cycle is decided, so the one before it leaves now
      expected_data_ready = (!head_valid || decided) && !stall_r && !write_backlog;
      check(data_tready === expected_data_ready, $sformatf(
            "data ready %b, expected %b", data_tready, expected_data_ready));
      joined = leave && need && stay_valid && tag_order(stay.tag, tag) == 0;
      zero_bytes = leave && enable && !joined;
      expected_event = zero_bytes && (head.beat.start || !cycle_event_done);
      check(framing_error === expected_event, $sformatf(
            "tone %s event %b, expected %b", tag_text(tag), framing_error, expected_event));
      check(symbol_start_seen === (leave && head.beat.start), "symbol start event not with the leaving start");
      check(ppdu_start_seen === (leave && head.beat.start && head.beat.ppdu),
            "ppdu start event not with the leaving ppdu start");
      check(swap_event_seen === (leave && head.beat.start && head.beat.ppdu),
            "swap event not with the leaving tone that swapped");
      if (drops > 0 && joined) total_drop_joins++;
      if (drops == 2) total_double_drops++;
      if (drops > 0 && zero_bytes && stay_valid) total_drop_zeros++;
      if (stall_r && ap_tvalid && need) total_stall_before_ap++;

      // A head is decided in the first cycle in which it is the head and the beat that decides it is in the slice,
      // unless its need changed while it waited.
      if (head_valid) begin
        if (cycle == head_since) begin
          head_need_first = need;
        end else if (need != head_need_first && !timed_out) begin
          head_need_changed = 1'b1;
        end
      end
      if (decided && !head_decided_seen) begin
        head_decided_seen = 1'b1;
        if (timed_out) expected_decided = head_timeout_cycle + 1;
        else if (!need) expected_decided = head_since;
        else if (stay_valid) expected_decided = stay.accepted + 1;
        else expected_decided = left_after.accepted + 1;
        if (expected_decided < head_since) expected_decided = head_since;
        if (!head_need_changed) begin
          latency_checks++;
          check(cycle == expected_decided, $sformatf(
                "tone %s decided in cycle %0d, expected %0d (head from %0d)",
                tag_text(
                    tag
                ),
                cycle,
                expected_decided,
                head_since
                ));
        end
      end

      // outcome of a tone that leaves against the order-only reference
      write_expected = leave;
      if (leave) begin
        expected = order_outcome(head.beat, enable, flushed);
        seen = '{data_id: head.beat.id, ap_id: joined ? stay.id : ZERO, raised: framing_error};
        check(same_outcome(seen, expected), $sformatf(
              "data beat %0d (%s): a priori beat %0d event %b, order reference gives %0d event %b",
              head.beat.id,
              tag_text(
                  tag
              ),
              seen.ap_id,
              seen.raised,
              expected.ap_id,
              expected.raised
              ));
        outcomes.push_back(seen);
        total_tones++;
        if (joined) run_joins++;
        if (framing_error) run_events++;
        write_bytes_expected = joined ? masked(stay) : '0;
        write_slot_expected  = slot_count % AP_SLOTS;
        slot_count++;
        cycle_event_done = (cycle_event_done && !head.beat.start) || expected_event;
        if (full_rate_run) begin
          if (last_leave >= 0) check(cycle == last_leave + 1, "tones not leaving one a cycle at full rate");
          last_leave = cycle;
        end
      end
      run_drops += drops;
      read_line = {read_line[0], leave && head.tag.tone % 2 == 0};

      // the slice after this cycle
      repeat (drops) void'(slice_model.pop_front());
      if (joined) void'(slice_model.pop_front());
      left_model = joined ? '{valid: 1'b1, last: stay.last, tag: stay.tag, accepted: stay.accepted} : left_after;

      // a beat taken while flushing is discarded, and the order reference passes it by
      pushed = ap_tvalid && ap_tready && !ref_flushing;
      if (ap_tvalid && ap_tready) begin
        if (ref_flushing) begin
          if (order_index <= ap_sent) begin
            order_index = ap_sent + 1;
            order_left  = left_model;
          end
        end else begin
          entry = ap_stream[ap_sent];
          entry.accepted = cycle;
          slice_model.push_back(entry);
        end
      end

      // wait count and time-out, from the slice at the start of this cycle
      limit = wait_limit((head_valid && head.beat.start && head.beat.ppdu && commit_pending) ? int'(ap_wait_shadow) :
                         int'(ap_wait));
      wait_step = need && !slice_decides;
      time_out = wait_step && limit > 0 && ref_wait_count + 1 >= limit;
      check(time_out_seen === time_out, $sformatf("time-out %b, expected %b", time_out_seen, time_out));
      wait_run = (head_valid && !leave) ? wait_run + 1 : 0;
      if (leave) ref_wait_count = 0;
      else if (wait_step) ref_wait_count++;

      // The slice is emptied, a beat taken in this cycle included, and none of it counts as leaving. The order
      // reference passes the emptied beats by.
      if (time_out) begin
        run_timeouts++;
        timeout_waits.push_back(wait_run);
        if (arm) run_arm_timeouts++;
        if (pushed) run_timeout_pushes++;
        slice_model.delete();
        if (order_index < ap_sent + int'(ap_tvalid && ap_tready)) begin
          order_index = ap_sent + int'(ap_tvalid && ap_tready);
          order_left  = left_model;
        end
        ref_timed_out_id   = head.beat.id;
        head_timeout_cycle = cycle;
      end

      // an arming write ends the flush at the first cycle from its own without an a priori beat presented
      armed = ref_flushing && (ref_arming || arm);
      flush_end = armed && !ap_tvalid;
      if (armed && ap_tvalid) run_arm_waits++;
      flushing_after = time_out || (ref_flushing && !flush_end);
      // a ppdu is flushed from a start that leaves while the port flushes, or from a time-out, to the next other start
      if (leave && head.beat.start && head.beat.ppdu) flushed_ppdu_after = time_out || ref_flushing || timed_out;
      else flushed_ppdu_after = time_out || ref_flushed_ppdu;
      if (flush_end) arms_seen++;
      ref_arming = armed && flushing_after;
      ref_flushing = flushing_after;
      ref_flushed_ppdu = flushed_ppdu_after;

      // register stand-in: writes are refused while a commit is pending, a ppdu start that leaves applies it
      commit_apply = leave && head.beat.start && head.beat.ppdu && commit_pending;
      commit_pending <= (commit_write && !commit_pending) || (commit_pending && !commit_apply);
      if (commit_apply) begin
        ap_enable <= ap_enable_shadow;
        ap_wait   <= ap_wait_shadow;
      end
      if (shadow_write && !commit_pending) begin
        ap_enable_shadow <= shadow_value;
        ap_wait_shadow   <= shadow_wait_value;
      end

      // the pairing side moves with the tone that leaves, the port side with the beat taken
      if (leave) begin
        side = side_after(side, head.beat);
        void'(data_slice.pop_front());
        if (timed_out) ref_timed_out_id = -1;
        if (head.beat.start && head.beat.ppdu) ppdu_starts++;
      end
      if (accept) begin
        belongs_port = beat.start || port_side.open;
        if (belongs_port) begin
          data_slice.push_back('{beat: beat, tag: tag_of(port_side, beat), bank: active_next, accepted: cycle});
        end else begin
          outcomes.push_back('{data_id: beat.id, ap_id: OUTSIDE, raised: 1'b0});
        end
        port_side = side_after(port_side, beat);
        if (full_rate_run && beat.start) begin
          if (last_start_accept >= 0) check(cycle == last_start_accept + TONES, "symbols not back to back");
          last_start_accept = cycle;
        end
      end
      if (full_rate_run && data_valid && !accept && beat.start) run_start_refusals++;
      new_head = data_slice.size() > 0 ? data_slice[0].beat.id : -1;
      if (new_head != head_id) begin
        head_id = new_head;
        head_since = cycle + 1;
        head_decided_seen = 1'b0;
        head_need_changed = 1'b0;
      end
      expected_ap_ready = slice_model.size() < 2 && !stall;

      // stalls, the backlog stand-in and the store's active bank
      stall_r <= stall;
      freeze_line <= {freeze_line[FREEZE_DELAY-2:0], stall};
      write_backlog <= backlog_next;
      active_bank <= active_next;
      stall <= (stall_id >= 0 && new_head == stall_id && wait_run < stall_cycles) || (!data_forced && $urandom_range(
          0, 999
      ) < stall_permille);
      backlog_next <= gate_block || (!data_forced && $urandom_range(1, 100) > gate_percent);
      arm_alone <= stall_id >= 0 && new_head == stall_id && wait_run == arm_at_wait;

      // sources, a beat stays presented until it is taken
      if (accept) void'(data_queue.pop_front());
      more = data_queue.size() > 0 &&
          ((data_valid && !accept) || (!data_hold && (data_forced || $urandom_range(0, 99) >= data_gap_percent)));
      data_valid <= more;
      if (more) beat <= data_queue[0];

      if (ap_tvalid && ap_tready) ap_sent++;
      if (ap_pause_left > 0) begin
        ap_pause_left--;
      end else if ($urandom_range(0, 99) < ap_pause_percent) begin
        ap_pause_left = $urandom_range(5, 20);
      end
      if (ap_release_id >= 0 && new_head == release_data_id && wait_run >= ap_release_wait) begin
        ap_released = 1'b1;
      end
      ap_held = ap_sent < ap_stream.size() &&
          ((ap_hold_id >= 0 && ap_stream[ap_sent].id >= ap_hold_id && ppdu_starts < ap_hold_starts) ||
           arms_seen < ap_stream[ap_sent].arms || (ap_stream[ap_sent].id == ap_release_id && !ap_released));
      more = ap_sent < ap_stream.size() &&
          ((ap_tvalid && !ap_tready) || (ap_pause_left == 0 && !ap_held && $urandom_range(0, 99) >= ap_gap_percent) ||
          (!ap_held && ap_stream[ap_sent].id == ap_release_id));
      ap_tvalid <= more;
      if (more && !(ap_tvalid && !ap_tready)) begin
        ap_tdata <= ap_stream[ap_sent].data;
        ap_tkeep <= ap_stream[ap_sent].keep;
        ap_tuser <= tuser_of(ap_stream[ap_sent].tag);
        ap_tlast <= ap_stream[ap_sent].last;
      end
    end
  end

  // scenario building: a host that numbers its ppdus and symbols, and the a priori beats it sends
  task automatic new_plan();
    plan_data.delete();
    plan_ap.delete();
    host_ppdu = -1;
    host_symbol = 0;
    host_enable = 1'b0;
    host_tlast = 1'b1;
    ppdu_first_beat = 0;
    ppdu_first = 1'b0;
    ap_hold_id = -1;
    host_arm_hold = 1;
    commit_with_stale = 1'b0;
    ap_release_id = -1;
    release_data_id = -1;
    stall_id = -1;
    arm_at_wait = -1;
  endtask

  // the last a priori beat of a ppdu carries tlast unless the host leaves it off
  task automatic end_ppdu_stream();
    if (host_tlast && plan_ap.size() > ppdu_first_beat) plan_ap[$].last = 1'b1;
    ppdu_first_beat = plan_ap.size();
    host_tlast = 1'b1;
  endtask

  task automatic begin_ppdu(input commit_e commit, input bit enable = 1'b1, input int wait_cycles = 0,
                            input int ap_wait_value = 0);
    end_ppdu_stream();
    ppdu_ap_wait = ap_wait_value;
    host_ppdu++;
    host_symbol = 0;
    ppdu_first  = 1'b1;
    ppdu_commit = commit;
    ppdu_enable = enable;
    ppdu_wait   = wait_cycles;
    if (commit != C_NONE) host_enable = enable;
  endtask

  task automatic push_data(input bit start, input bit ppdu, input bit last, input int ppdu_number,
                           input int symbol_number);
    data_beat_t data_beat;
    data_beat = '{
        start: start,
        ppdu: ppdu,
        last: last,
        ppdu_number: (ppdu_number + 16) % 16,
        symbol_number: symbol_number % 65536,
        id: next_data_id,
        commit: C_NONE,
        enable: 1'b0,
        wait_cycles: 0,
        ap_wait: 0
    };
    next_data_id++;
    if (start && ppdu && ppdu_first) begin
      data_beat.commit = ppdu_commit;
      data_beat.enable = ppdu_enable;
      data_beat.wait_cycles = ppdu_wait;
      data_beat.ap_wait = ppdu_ap_wait;
      ppdu_first = 1'b0;
    end
    plan_data.push_back(data_beat);
  endtask

  // a beat carries its own id in its low word, which stays kept, so a join names the beat it took
  task automatic push_ap(input int ppdu, input int symbol, input int tone_index);
    ap_beat_t ap_beat;
    for (int word = 0; word < AP_TDATA_W / 32; word++) ap_beat.data[32*word+:32] = $urandom;
    ap_beat.data[31:0] = next_ap_id;
    ap_beat.keep = {AP_TKEEP_W{1'b1}};
    if ($urandom_range(0, 3) == 0) begin
      for (int lane_byte = 4; lane_byte < AP_TKEEP_W; lane_byte++) ap_beat.keep[lane_byte] = 1'($urandom_range(0, 1));
    end
    ap_beat.tag  = make_tag(ppdu, symbol, tone_index);
    ap_beat.last = 1'b0;
    ap_beat.id   = next_ap_id;
    ap_beat.arms = host_arm_hold;
    next_ap_id++;
    plan_ap.push_back(ap_beat);
  endtask

  // Data beats of one host symbol with the host's fields, the ppdu start flag on the first symbol of a ppdu. A
  // stray start carries the fields of the symbol it cuts, so it is a start bit set by mistake.
  task automatic data_symbol(input data_kind_e kind, input int position = 0);
    data_symbol_of(kind, position, host_ppdu, host_symbol);
  endtask

  task automatic data_symbol_of(input data_kind_e kind, input int position, input int ppdu_number,
                                input int symbol_number);
    bit first;
    first = ppdu_first;
    if (first && kind == D_NO_START) $fatal(1, "a ppdu cannot begin with a symbol without its start bit");
    case (kind)
      D_SHORT: begin
        for (int index = 0; index < position; index++) begin
          push_data(index == 0, first && index == 0, 1'b0, ppdu_number, symbol_number);
        end
      end
      default: begin
        for (int index = 0; index < TONES; index++) begin
          bit start;
          bit ppdu;
          bit last;
          start = (index == 0 && kind != D_NO_START) || ((kind == D_STRAY || kind == D_STRAY_PPDU) && index == position);
          ppdu = (first && index == 0) || (kind == D_STRAY_PPDU && index == position);
          last = (index == TONES - 1 && kind != D_NO_TLAST) || (kind == D_EARLY_TLAST && index == position);
          push_data(start, ppdu, last, ppdu_number, symbol_number);
        end
      end
    endcase
  endtask

  // beats outside any symbol, with tlast on the last one when asked
  task automatic data_outside(input int count, input bit with_last);
    for (int index = 0; index < count; index++) push_data(1'b0, 1'b0, with_last && index == count - 1, host_ppdu, 0);
  endtask

  task automatic ap_symbol(input ap_kind_e kind, input int ppdu, input int symbol, input int position = 0);
    case (kind)
      A_NONE:  ;
      A_SHORT: for (int index = 0; index < position; index++) push_ap(ppdu, symbol, index);
      A_LOST:  for (int index = 0; index < TONES; index++) if (index != position) push_ap(ppdu, symbol, index);
      A_REPEAT: begin
        for (int index = 0; index < TONES; index++) begin
          push_ap(ppdu, symbol, index);
          if (index == position) push_ap(ppdu, symbol, index);
        end
      end
      A_EARLIER: begin
        for (int index = 0; index < TONES; index++) begin
          push_ap(ppdu, symbol, index);
          if (index == position) push_ap(ppdu, symbol, $urandom_range(0, index));
        end
      end
      A_SWAP: begin
        for (int index = 0; index < TONES; index++) begin
          if (index == position && index < TONES - 1) push_ap(ppdu, symbol, index + 1);
          else if (index == position + 1) push_ap(ppdu, symbol, index - 1);
          else push_ap(ppdu, symbol, index);
        end
      end
      A_LONG:  for (int index = 0; index < TONES + position; index++) push_ap(ppdu, symbol, index);
      A_PASSED: begin
        for (int index = 0; index < TONES; index++) begin
          if (index == position && symbol > 0) push_ap(ppdu, symbol - 1, $urandom_range(0, TONES - 1));
          push_ap(ppdu, symbol, index);
        end
      end
      default: for (int index = 0; index < TONES; index++) push_ap(ppdu, symbol, index);
    endcase
  endtask

  // one host symbol: its data beats, and its a priori beats when the host sends them
  task automatic host_symbol_of(input data_kind_e data_kind, input int data_position, input ap_kind_e ap_kind,
                                input int ap_position = 0, input bit send_anyway = 1'b0);
    data_symbol(data_kind, data_position);
    if (host_enable || send_anyway) ap_symbol(ap_kind, host_ppdu, host_symbol, ap_position);
    host_symbol++;
  endtask

  task automatic good_symbols(input int count);
    repeat (count) host_symbol_of(D_FULL, 0, A_GOOD);
  endtask

  // a priori beats beyond the data, or of a ppdu whose enable is clear
  task automatic ap_only_symbol(input ap_kind_e kind = A_GOOD);
    ap_symbol(kind, host_ppdu, host_symbol);
    host_symbol++;
  endtask

  task automatic write_commit();
    @(negedge clk);
    commit_write = 1'b1;
    @(negedge clk);
    commit_write = 1'b0;
  endtask

  task automatic write_shadow(input bit enable, input int wait_value = 0);
    @(negedge clk);
    shadow_write = 1'b1;
    shadow_value = enable;
    shadow_wait_value = AP_WAIT_W'(wait_value);
    @(negedge clk);
    shadow_write = 1'b0;
  endtask

  task automatic drain();
    int idle_cycles;
    idle_cycles = 0;
    while ((data_queue.size() > 0 || data_slice.size() > 0) && idle_cycles < STALL_LIMIT) begin
      @(negedge clk);
      idle_cycles = (accept || ap_write) ? 0 : idle_cycles + 1;
    end
    check(data_queue.size() == 0 && data_slice.size() == 0, $sformatf(
          "data side stuck at beat %0d start %b ppdu %b, head %0d, enable %b shadow %b pending %b, a priori sent %0d of %0d",
          beat.id,
          beat.start,
          beat.ppdu,
          head_id,
          ap_enable,
          ap_enable_shadow,
          commit_pending,
          ap_sent,
          ap_stream.size()
          ));
    if (data_queue.size() > 0) data_queue.delete();
  endtask

  // A ppdu start with a commit: the commit is made with the port idle, completes in the cycle before the beat is
  // first presented, while the beat waits at the port, in the cycle in which the start leaves the data slice, in
  // the cycle at whose end the start times out, or while the start waits at the data head.
  task automatic present_commit(input data_beat_t data_beat);
    int limit;
    int waited;
    drain();
    while (!commit_with_stale && ap_sent < ap_stream.size() && ap_stream[ap_sent].arms == 0) @(negedge clk);
    write_shadow(data_beat.enable, data_beat.ap_wait);
    case (data_beat.commit)
      C_PRESENT: begin
        data_hold   = 1'b1;
        data_forced = 1'b1;
        data_queue.push_back(data_beat);
        @(negedge clk);
        commit_write = 1'b1;
        data_hold = 1'b0;
        @(negedge clk);
        commit_write = 1'b0;
        check(data_valid && beat.id == data_beat.id, "ppdu start not presented right after its commit");
        data_forced = 1'b0;
      end
      // the backlog stand-in reaches the data ready register one cycle after it is set
      C_WAITING: begin
        gate_block = 1'b1;
        repeat (2) @(negedge clk);
        data_queue.push_back(data_beat);
        do @(negedge clk); while (!data_valid);
        repeat (data_beat.wait_cycles) @(negedge clk);
        check(data_valid && !data_tready && beat.id == data_beat.id, "ppdu start not waiting at its commit");
        commit_write = 1'b1;
        @(negedge clk);
        commit_write = 1'b0;
        gate_block   = 1'b0;
      end

      // the leave is seen on the data side's ppdu-start event, which the cycle reference checks on its own
      C_SAME: begin
        data_queue.push_back(data_beat);
        waited = 0;
        while (!(ppdu_start_seen && data_slice.size() > 0 && data_slice[0].beat.id == data_beat.id) &&
               waited < STALL_LIMIT) begin
          @(negedge clk);
          waited++;
        end
        check(waited < STALL_LIMIT, "ppdu start never left the data slice for its commit");
        commit_write = 1'b1;
        @(negedge clk);
        commit_write = 1'b0;
      end

      // the commit completes in the cycle at whose end the waiting start times out
      C_TIMEOUT: begin
        data_queue.push_back(data_beat);
        limit  = wait_limit(int'(ap_wait));
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (!(data_slice.size() > 0 && data_slice[0].beat.id == data_beat.id && wait_run == limit - 1) &&
                   waited < STALL_LIMIT);
        check(waited < STALL_LIMIT, "ppdu start never reached its last cycle before the time-out");
        commit_write = 1'b1;
        @(negedge clk);
        commit_write = 1'b0;
      end

      C_HEAD: begin
        data_queue.push_back(data_beat);
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (!(data_slice.size() > 0 && data_slice[0].beat.id == data_beat.id &&
                     wait_run == data_beat.wait_cycles) && waited < STALL_LIMIT);
        check(waited < STALL_LIMIT, "ppdu start never waited at the data head for its commit");
        commit_write = 1'b1;
        @(negedge clk);
        commit_write = 1'b0;
      end

      // the host reads STATUS bit 11 until the flush that its arming write ends is over
      default: begin
        write_commit();
        while (ref_arming) @(negedge clk);
        repeat (2) @(negedge clk);
        data_queue.push_back(data_beat);
      end
    endcase
  endtask

  task automatic set_timing(input timing_e timing);
    case (timing)
      T_EARLY: begin
        ap_gap_percent = 0;
        ap_pause_percent = 0;
        data_gap_percent = 50;
        gate_percent = 80;
        stall_permille = 0;
      end
      T_LATE: begin
        ap_gap_percent = 40;
        ap_pause_percent = 6;
        data_gap_percent = 0;
        gate_percent = 100;
        stall_permille = stalls_allowed ? 40 : 0;
      end
      default: begin
        ap_gap_percent = 25;
        ap_pause_percent = 0;
        data_gap_percent = 25;
        gate_percent = 85;
        stall_permille = stalls_allowed ? 20 : 0;
      end
    endcase
  endtask

  task automatic reset_dut(input int cycles = 3);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask


  // a beat above every data tag of the scenario ends the a priori stream, so no data beat waits for ever
  task automatic push_sentinel();
    ap_beat_t last_beat;
    last_beat = '{
        tag: make_tag(host_ppdu + 3, 0, 0),
        last: 1'b1,
        data: '0,
        keep: '1,
        id: next_ap_id,
        arms: host_arm_hold,
        accepted: 0
    };
    last_beat.data[31:0] = next_ap_id;
    next_ap_id++;
    ap_stream.push_back(last_beat);
  endtask

  task automatic start_streams();
    end_ppdu_stream();
    data_queue.delete();
    ap_stream = plan_ap;
    push_sentinel();
    ap_sent = 0;
    ppdu_starts = 0;
    order_index = 0;
    outcomes.delete();
    timeout_waits.delete();
    run_timeouts = 0;
    run_arm_timeouts = 0;
    run_timeout_pushes = 0;
    run_arm_waits = 0;
    ap_released = 1'b0;
    run_events = 0;
    run_joins = 0;
    run_drops = 0;
  endtask

  task automatic feed(input int first, input int count);
    for (int index = first; index < first + count; index++) begin
      if (plan_data[index].commit != C_NONE) begin
        present_commit(plan_data[index]);
      end else begin
        while (data_queue.size() > QUEUE_AHEAD) @(negedge clk);
        data_queue.push_back(plan_data[index]);
      end
    end
  endtask

  // one run of the plan from reset; every timing of a plan must give the outcomes of its first run
  task automatic run_plan(input string name, input timing_e timing, input int joins, input int events,
                          input int pause_at = -1, input int pause_cycles = 0, input int timeouts = 0,
                          input int timeout_wait = 0, input int arm_timeouts = 0);
    sources_off = 1'b1;
    reset_dut();
    sources_off = 1'b0;
    set_timing(timing);
    start_streams();
    if (pause_at >= 0) begin
      feed(0, pause_at);
      drain();
      repeat (pause_cycles) @(negedge clk);
      feed(pause_at, plan_data.size() - pause_at);
    end else begin
      feed(0, plan_data.size());
    end
    drain();
    repeat (4) @(negedge clk);
    check(outcomes.size() == plan_data.size(), $sformatf(
          "%s: %0d data beats accepted of %0d", name, outcomes.size(), plan_data.size()));
    if (joins >= 0) begin
      check(run_joins == joins, $sformatf("%s: %0d joins, expected %0d", name, run_joins, joins));
    end
    if (events >= 0) begin
      check(run_events == events, $sformatf("%s: %0d events, expected %0d", name, run_events, events));
    end
    check(run_timeouts == timeouts && run_arm_timeouts == arm_timeouts, $sformatf(
          "%s: %0d time-outs, %0d of them with an arming write, expected %0d and %0d",
          name,
          run_timeouts,
          run_arm_timeouts,
          timeouts,
          arm_timeouts
          ));
    foreach (timeout_waits[index]) begin
      if (timeout_wait < 0) continue;
      check(timeout_waits[index] == timeout_wait, $sformatf(
            "%s: time-out after %0d cycles of waiting, expected %0d", name, timeout_waits[index], timeout_wait));
    end
    if (timing == T_EARLY) begin
      first_outcomes = outcomes;
    end else begin
      check(same_outcomes(outcomes, first_outcomes), $sformatf(
            "%s: outcomes with timing %s differ from the early run", name, timing.name()));
    end
    $display("%s %s: %0d beats, %0d joins, %0d events, %0d drops", name, timing.name(), outcomes.size(), run_joins,
             run_events, run_drops);
    total_joins += run_joins;
    total_events += run_events;
    total_drops += run_drops;
    total_timeout_pushes += run_timeout_pushes;
    total_arm_waits += run_arm_waits;
    cases_run++;
  endtask

  task automatic run_all_timings(input string name, input int joins = -1, input int events = -1,
                                 input int pause_at = -1, input int pause_cycles = 0, input int timeouts = 0,
                                 input int timeout_wait = 0, input int arm_timeouts = 0);
    run_plan(name, T_EARLY, joins, events, pause_at, pause_cycles, timeouts, timeout_wait, arm_timeouts);
    run_plan(name, T_LEVEL, joins, events, pause_at, pause_cycles, timeouts, timeout_wait, arm_timeouts);
    run_plan(name, T_LATE, joins, events, pause_at, pause_cycles, timeouts, timeout_wait, arm_timeouts);
  endtask

  // a ppdu whose first start has no a priori beat at all, so it waits on the empty slice
  task automatic ppdu_without_stream(input commit_e commit, input int symbols, input int ap_wait_value = 0);
    begin_ppdu(commit, 1'b1, 0, ap_wait_value);
    repeat (symbols) host_symbol_of(D_FULL, 0, A_NONE);
  endtask

  // every timing of a plan, where no data beat may join an a priori beat with an id from first_id up to last_id
  task automatic run_all_timings_without(input string name, input int joins, input int events, input int first_id,
                                         input int last_id);
    timing_e timings[3] = '{T_EARLY, T_LEVEL, T_LATE};
    int taken;
    foreach (timings[index]) begin
      run_plan(name, timings[index], joins, events);
      taken = 0;
      foreach (outcomes[beat_index]) begin
        if (outcomes[beat_index].ap_id >= first_id && outcomes[beat_index].ap_id < last_id) taken++;
      end
      check(taken == 0, $sformatf(
            "%s %s: %0d data beats joined with beats of the old stream", name, timings[index].name(), taken));
    end
  endtask

  // A stream of ppdu 0 that runs two beats past its data and on into a symbol 1 that its data never has, then
  // ppdus with the enable clear, then a ppdu with the enable set again. The slice holds two of the extra beats
  // when the first disabled ppdu starts, and the rest must drain through it while the enable is clear. The
  // source keeps the last ppdu's beats back until the data port is within seven ppdus of it, because the slice
  // takes beats while the enable is clear and would drop them as earlier.
  task automatic long_stream_then_disabled(input int disabled, input int symbols, output int first_id,
                                           output int last_id);
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    first_id = next_ap_id;
    push_ap(host_ppdu, 0, TONES);
    push_ap(host_ppdu, 0, TONES + 1);
    ap_symbol(A_GOOD, host_ppdu, 1);
    last_id = next_ap_id;
    begin_ppdu(C_IDLE, 1'b0);
    good_symbols(1);
    for (int ppdu = 1; ppdu < disabled; ppdu++) begin
      begin_ppdu(C_NONE);
      good_symbols(1);
    end
    ap_hold_id = next_ap_id;
    ap_hold_starts = disabled - 5;
    begin_ppdu(C_IDLE, 1'b1);
    good_symbols(symbols);
  endtask

  // random plan, with every data and a priori fault, enables switched by commits of every kind, and at most four
  // disabled ppdus in a row so that the a priori source stays within seven ppdus of the data port
  task automatic random_plan(input int ppdus);
    int disabled_run;
    int symbols;
    int draw;
    data_kind_e data_kind;
    ap_kind_e ap_kind;
    new_plan();
    disabled_run = 0;
    for (int ppdu = 0; ppdu < ppdus; ppdu++) begin
      draw = $urandom_range(0, 99);
      if (ppdu == 0) begin
        begin_ppdu(commit_e'($urandom_range(1, 3)), 1'b1, $urandom_range(0, 2));
      end else if (draw < 35 || (disabled_run >= 4 && !host_enable)) begin
        begin_ppdu(commit_e'($urandom_range(1, 3)), disabled_run >= 4 ? 1'b1 : 1'($urandom_range(0, 2) != 0),
                   $urandom_range(0, 2));
      end else begin
        begin_ppdu(C_NONE);
      end
      disabled_run = host_enable ? 0 : disabled_run + 1;
      host_tlast = $urandom_range(0, 4) != 0;
      symbols = $urandom_range(1, 4);
      for (int symbol = 0; symbol < symbols; symbol++) begin
        draw = $urandom_range(0, 99);
        data_kind = draw < 70 ? D_FULL : draw < 75 ? D_NO_TLAST : draw < 81 ? D_EARLY_TLAST : draw < 86 ? D_NO_START :
            draw < 90 ? D_STRAY : draw < 93 ? D_STRAY_PPDU : D_SHORT;
        if (symbol == 0 && data_kind == D_NO_START) data_kind = D_FULL;
        draw = $urandom_range(0, 99);
        ap_kind = draw < 60 ? A_GOOD : ap_kind_e'($urandom_range(1, 8));
        if (symbol == symbols - 1 && $urandom_range(0, 9) == 0) ap_kind = A_NONE;
        host_symbol_of(data_kind, $urandom_range(1, TONES - 1), ap_kind, $urandom_range(0, TONES - 2), $urandom_range(
                       0, 3) == 0);
        if ($urandom_range(0, 11) == 0) data_outside($urandom_range(1, 2 * TONES), 1'($urandom_range(0, 1)));
      end
      if (host_enable && $urandom_range(0, 9) == 0) ap_only_symbol();
    end
  endtask

  // Reset while both ports present a beat in ppdu 10 or 11. Both beats are taken in the first cycle after reset.
  // What is left of the cut a priori stream keeps coming and is dropped by the rules, because its ppdu fields lie
  // 8 or more below the new ppdu 0.
  task automatic run_reset_in_traffic(input timing_e timing);
    int first_id;
    int ppdus_seen;
    int reset_id;
    int joins_before;
    int events_before;
    int waited;
    sources_off = 1'b1;
    reset_dut();
    sources_off = 1'b0;
    set_timing(timing);
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    for (int ppdu = 1; ppdu < 12; ppdu++) begin
      begin_ppdu(C_NONE);
      good_symbols(2);
    end
    ppdus_seen = 0;
    first_id   = 0;
    foreach (plan_data[index]) begin
      if (plan_data[index].start && plan_data[index].ppdu) begin
        if (ppdus_seen == 10) first_id = plan_data[index].id;
        ppdus_seen++;
      end
    end
    start_streams();
    feed(0, plan_data.size() - TONES);
    waited = 0;
    while (!(data_valid && !beat.start && beat.id > first_id && ap_tvalid && ap_stream[ap_sent].tag.ppdu >= 8) &&
           waited < STALL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < STALL_LIMIT, "no cycle in ppdu 10 or 11 with both ports presenting");

    reset_id = beat.id;
    data_hold = 1'b1;
    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(data_valid && ap_tvalid && data_tready && ap_tready && beat.id == reset_id,
          "beats not presented across the reset, or the wrong readiness in the first cycle after it");
    @(negedge clk);
    check(outcomes.size() > 0 && outcomes[$].data_id == reset_id && outcomes[$].ap_id == OUTSIDE,
          "data beat not taken alone in the first cycle after reset");
    data_queue.delete();
    data_hold = 1'b0;

    // the stream after reset, behind what is left of the cut one
    new_plan();
    begin_ppdu(C_WAITING, 1'b1, 1);
    good_symbols(2);
    begin_ppdu(C_NONE);
    good_symbols(1);
    end_ppdu_stream();
    foreach (plan_ap[index]) ap_stream.push_back(plan_ap[index]);
    push_sentinel();
    joins_before  = run_joins;
    events_before = run_events;
    feed(0, plan_data.size());
    drain();
    repeat (4) @(negedge clk);
    check(run_joins - joins_before == 3 * TONES && run_events == events_before, $sformatf(
          "%0d joins and %0d events after the reset, expected %0d and none",
          run_joins - joins_before,
          run_events - events_before,
          3 * TONES
          ));
    $display("reset in traffic %s: %0d beats, %0d joins, %0d events, %0d drops", timing.name(), outcomes.size(),
             run_joins, run_events, run_drops);
    total_joins += run_joins;
    total_events += run_events;
    total_drops += run_drops;
    cases_run++;
  endtask

  // A reset forgets the last beat that left the slice. Before it, a ppdu's stream ends with tlast on tone 7 of
  // symbol 0, and after it a symbol 1 of the same ppdu field must wait for its own late beats and join them.
  task automatic run_reset_forgets_last();
    sources_off = 1'b1;
    reset_dut();
    sources_off = 1'b0;
    set_timing(T_LEVEL);
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    start_streams();
    feed(0, plan_data.size());
    drain();
    repeat (4) @(negedge clk);
    check(run_joins == TONES, $sformatf("%0d joins before the reset, expected %0d", run_joins, TONES));

    sources_off = 1'b1;
    reset_dut();
    sources_off = 1'b0;
    new_plan();
    begin_ppdu(C_IDLE);
    data_symbol_of(D_FULL, 0, 0, 1);
    ap_symbol(A_GOOD, 0, 1);
    start_streams();
    ap_pause_left = 80;
    feed(0, plan_data.size());
    drain();
    repeat (4) @(negedge clk);
    check(run_joins == TONES && run_events == 0, $sformatf(
          "%0d joins and %0d events after the reset, expected %0d and none", run_joins, run_events, TONES));
    $display("reset forgets the last beat: %0d joins, %0d events", run_joins, run_events);
    total_joins += run_joins;
    cases_run++;
  endtask

  // A well-framed stream with the a priori source ahead and the data source presenting a beat in every cycle:
  // no start is refused, symbols follow each other every TONES cycles and tones leave one a cycle.
  task automatic run_full_rate();
    int waited;
    sources_off = 1'b1;
    reset_dut();
    sources_off = 1'b0;
    set_timing(T_EARLY);
    data_gap_percent = 0;
    gate_percent = 100;
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(3);
    begin_ppdu(C_NONE);
    good_symbols(3);
    begin_ppdu(C_NONE);
    good_symbols(2);
    plan_data[0].commit = C_NONE;
    start_streams();
    write_shadow(1'b1);
    write_commit();
    waited = 0;
    while ((ref_flushing || slice_model.size() < 2) && waited < STALL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < STALL_LIMIT, "a priori slice never filled ahead of the data");
    data_forced = 1'b1;
    full_rate_run = 1'b1;
    last_start_accept = -1;
    last_leave = -1;
    run_start_refusals = 0;
    feed(0, plan_data.size());
    drain();
    full_rate_run = 1'b0;
    data_forced   = 1'b0;
    repeat (4) @(negedge clk);
    check(outcomes.size() == plan_data.size() && run_joins == 8 * TONES && run_events == 0, $sformatf(
          "full rate: %0d beats, %0d joins, %0d events", outcomes.size(), run_joins, run_events));
    check(run_start_refusals == 0, $sformatf("full rate: %0d cycles with a start refused", run_start_refusals));
    $display("full rate: %0d beats, %0d joins, starts every %0d cycles", outcomes.size(), run_joins, TONES);
    total_joins += run_joins;
    cases_run++;
  endtask

  initial begin
    int holds_before;
    repeat (4) @(negedge clk);

    // well framed streams over two ppdus, no commit at the second
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(3);
    begin_ppdu(C_NONE);
    good_symbols(2);
    run_all_timings("good", 5 * TONES, 0);

    // a priori beats missing: the end of a symbol, one beat, a whole symbol
    new_plan();
    begin_ppdu(C_PRESENT);
    good_symbols(1);
    host_symbol_of(D_FULL, 0, A_SHORT, 5);
    host_symbol_of(D_FULL, 0, A_LOST, 3);
    host_symbol_of(D_FULL, 0, A_NONE);
    good_symbols(1);
    run_all_timings("missing", 4 * TONES - 4, 3);

    // extra a priori beats: repeated, earlier than the beat before, of a passed symbol, past the last tone
    new_plan();
    begin_ppdu(C_WAITING, 1'b1, 0);
    host_symbol_of(D_FULL, 0, A_REPEAT, 2);
    host_symbol_of(D_FULL, 0, A_EARLIER, 5);
    host_symbol_of(D_FULL, 0, A_PASSED, 3);
    host_symbol_of(D_FULL, 0, A_LONG, 2);
    good_symbols(1);
    run_all_timings("extra", 5 * TONES, 0);

    // two beats in swapped order, the first one's data beat takes zero bytes from the higher head
    new_plan();
    begin_ppdu(C_IDLE);
    host_symbol_of(D_FULL, 0, A_SWAP, 3);
    good_symbols(1);
    run_all_timings("swapped", 2 * TONES - 1, 1);

    // a priori stream of a ppdu shorter than its data and ended by tlast, then one longer than its data
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(2);
    host_symbol_of(D_FULL, 0, A_NONE);
    begin_ppdu(C_NONE);
    good_symbols(2);
    ap_only_symbol();
    ap_only_symbol();
    begin_ppdu(C_NONE);
    good_symbols(1);
    run_all_timings("ppdu_short_long", 5 * TONES, 1);

    // a short stream without tlast, whose data beats wait for the next ppdu's first beat
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(2);
    host_symbol_of(D_FULL, 0, A_NONE);
    host_tlast = 1'b0;
    begin_ppdu(C_NONE);
    good_symbols(1);
    run_all_timings("ppdu_short_no_tlast", 3 * TONES, 1);

    // a data symbol without its start bit, whose a priori beats are dropped at the next symbol
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    host_symbol_of(D_NO_START, 0, A_GOOD);
    good_symbols(2);
    run_all_timings("no_start", 3 * TONES, 0);

    // runs of beats outside a symbol, with and without tlast
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    data_outside(TONES + 1, 1'b1);
    good_symbols(1);
    data_outside(TONES, 1'b0);
    data_outside(TONES, 1'b1);
    good_symbols(1);
    data_outside(TONES - 1, 1'b1);
    good_symbols(1);
    run_all_timings("outside_runs", 4 * TONES, 0);

    // a start bit set by mistake inside a symbol, which zeroes the cut-in symbol
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    host_symbol_of(D_STRAY, 3, A_GOOD);
    good_symbols(2);
    run_all_timings("stray_start", 3 * TONES + 3, 1);

    // a stray start with tlast, a cut-in symbol of one beat
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    host_symbol_of(D_STRAY, TONES - 1, A_GOOD);
    good_symbols(2);
    run_all_timings("stray_last", 4 * TONES - 1, 1);

    // a stray start that also carries mark and ppdu is a start bit set by mistake all the same
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    host_symbol_of(D_STRAY_PPDU, 3, A_GOOD);
    good_symbols(1);
    begin_ppdu(C_NONE);
    good_symbols(2);
    run_all_timings("stray_ppdu_start", 4 * TONES + 3, 1);

    // a short data symbol cut by the next symbol's start, which takes zero bytes on tone 0 only
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    host_symbol_of(D_SHORT, 5, A_GOOD);
    good_symbols(2);
    run_all_timings("short_data", 3 * TONES + 4, 1);

    // data symbols ended early by tlast, and one without tlast
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    host_symbol_of(D_EARLY_TLAST, 4, A_GOOD);
    host_symbol_of(D_NO_TLAST, 0, A_GOOD);
    host_symbol_of(D_EARLY_TLAST, 0, A_GOOD);
    good_symbols(1);
    run_all_timings("early_and_no_tlast", 3 * TONES + 6, 0);

    // a ppdu start with tlast, a one-beat symbol
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    begin_ppdu(C_NONE);
    host_symbol_of(D_EARLY_TLAST, 0, A_GOOD);
    good_symbols(1);
    begin_ppdu(C_NONE);
    good_symbols(1);
    run_all_timings("one_beat_ppdu", 3 * TONES + 1, 0);

    // the enable off for six ppdus, while the next enabled ppdu's first beats wait in the slice seven ahead
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    begin_ppdu(C_IDLE, 1'b0);
    good_symbols(1);
    for (int ppdu = 2; ppdu < 7; ppdu++) begin
      begin_ppdu(C_NONE);
      good_symbols(1);
    end
    begin_ppdu(C_WAITING, 1'b1, 2);
    good_symbols(2);
    run_all_timings("disabled_ppdus", 3 * TONES, 0);

    // a priori beats sent for a ppdu whose enable is clear, dropped once the next ppdu starts
    new_plan();
    begin_ppdu(C_PRESENT);
    good_symbols(1);
    begin_ppdu(C_WAITING, 1'b0, 1);
    data_symbol(D_FULL);
    ap_only_symbol();
    data_symbol(D_FULL);
    ap_only_symbol();
    begin_ppdu(C_WAITING, 1'b1, 1);
    good_symbols(1);
    run_all_timings("disabled_with_beats", 2 * TONES, 0);

    // the rest of a long stream waits in the slice while the enable is cleared, and goes as soon as the next
    // ppdu starts, with the enable term off
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    ap_only_symbol();
    ap_only_symbol();
    begin_ppdu(C_IDLE, 1'b0);
    good_symbols(2);
    begin_ppdu(C_WAITING, 1'b1, 0);
    good_symbols(1);
    run_all_timings("old_ppdu_dropped", 2 * TONES, 0);

    // a start whose ppdu field lies before the current ppdu: heads with its own tags are dropped as old
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    begin_ppdu(C_NONE);
    good_symbols(1);
    data_symbol_of(D_FULL, 0, host_ppdu - 1, 1);
    ap_symbol(A_GOOD, host_ppdu - 1, 1);
    run_all_timings("stale_ppdu", 2 * TONES, 1);

    // the enable switched at ppdu starts by commits of every kind, and kept by a commit and without one
    new_plan();
    begin_ppdu(C_PRESENT);
    good_symbols(1);
    begin_ppdu(C_WAITING, 1'b0, 0);
    good_symbols(1);
    begin_ppdu(C_NONE);
    good_symbols(1);
    begin_ppdu(C_WAITING, 1'b1, 2);
    good_symbols(2);
    begin_ppdu(C_PRESENT, 1'b1);
    good_symbols(1);
    begin_ppdu(C_PRESENT, 1'b0);
    good_symbols(1);
    begin_ppdu(C_IDLE, 1'b1);
    good_symbols(1);
    begin_ppdu(C_WAITING, 1'b0, 2);
    good_symbols(1);
    begin_ppdu(C_PRESENT, 1'b1);
    good_symbols(1);
    run_all_timings("enable_switch", 6 * TONES, 0);

    // ppdu fields past 15
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    for (int ppdu = 1; ppdu < 20; ppdu++) begin
      begin_ppdu(C_NONE);
      good_symbols(1 + ppdu % 2);
    end
    run_all_timings("ppdu_wrap", 30 * TONES, 0);

    // A long stream runs on into nine ppdus with the enable clear. Once the first of them starts, the rest of the
    // stream drains, so the ppdu that sets the enable again joins its own beats.
    long_stream_then_disabled(9, 1, stale_first, stale_last);
    run_all_timings_without("long_stream_nine_disabled", 2 * TONES, 0, stale_first, stale_last);

    // The same through fifteen such ppdus, after which the ppdu field is 0 again. Symbol 1 of the new ppdu 0
    // joins its own beats, never the old stream's symbol 1.
    long_stream_then_disabled(15, 2, stale_first, stale_last);
    run_all_timings_without("long_stream_field_reused", 3 * TONES, 0, stale_first, stale_last);

    // A short symbol 2 cut by the start of symbol 1, sent in this order on both ports, with the data port idle
    // for a while before the cut-in start. The cut-in symbol lies below the one it cuts, so all of it takes zero
    // bytes with one event, and only symbol 0 and the four tones of symbol 2 are joined.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    data_symbol_of(D_SHORT, 4, host_ppdu, 2);
    ap_symbol(A_SHORT, host_ppdu, 2, 4);
    pause_index = plan_data.size();
    data_symbol_of(D_FULL, 0, host_ppdu, 1);
    ap_symbol(A_GOOD, host_ppdu, 1);
    run_all_timings("lower_cut_in", TONES + 4, 1, pause_index, 20);

    // A short symbol 1 cut by the start of a symbol whose ppdu field lies before the cut one's. The cut-in symbol
    // is not above the one it cuts, so all of it takes zero bytes with one event.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    data_symbol_of(D_SHORT, 4, host_ppdu, 1);
    ap_symbol(A_SHORT, host_ppdu, 1, 4);
    data_symbol_of(D_FULL, 0, host_ppdu - 1, 0);
    ap_symbol(A_GOOD, host_ppdu - 1, 0);
    run_all_timings("earlier_ppdu_cut_in", TONES + 4, 1);

    // A short symbol 1 with one a priori beat past its data, cut by the start of the next ppdu's symbol 0, whose
    // own tone 0 beat is missing. The cut-in start takes zero bytes without the slice and makes the next ppdu
    // current, so its tone 1 drops the stale beat as earlier and joins the beat behind it in one cycle.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    data_symbol_of(D_SHORT, 4, host_ppdu, 1);
    ap_symbol(A_SHORT, host_ppdu, 1, 5);
    data_symbol_of(D_FULL, 0, host_ppdu + 1, 0);
    ap_symbol(A_LOST, host_ppdu + 1, 0, 0);
    run_all_timings("next_ppdu_cut_in_behind_stale", 2 * TONES + 3, 1);

    // A stream that ends with tlast after symbol 0, then a symbol 1 without a priori beats. Its start and tones
    // find the slice empty after that tlast and take zero bytes, with one event. The closing beat is held back,
    // so the slice stays empty.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    end_ppdu_stream();
    host_symbol_of(D_FULL, 0, A_NONE);
    ap_release_id = next_ap_id;
    run_all_timings("ended_stream_next_symbol", TONES, 1);

    // A ppdu without a priori beats times out on the empty slice after 1,024 cycles with AP_WAIT 1. Its two
    // symbols take zero bytes with one event each, and the next ppdu's beats wait until the flush has ended.
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    ppdu_without_stream(C_NONE, 2);
    host_arm_hold = 2;
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_no_stream", 2 * TONES, 2, -1, 0, 1, WAIT_UNIT);

    // the same with AP_WAIT 2 in the active configuration, 2,048 cycles
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 2);
    good_symbols(1);
    ppdu_without_stream(C_NONE, 1);
    host_arm_hold = 2;
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_active_wait", 2 * TONES, 1, -1, 0, 1, 2 * WAIT_UNIT);

    // A start that applies a commit takes AP_WAIT from the shadow register, 1 against 2 active, and the ppdu
    // after it stays flushed with its enable set.
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 2);
    good_symbols(1);
    ppdu_without_stream(C_PRESENT, 1, 1);
    begin_ppdu(C_NONE);
    host_symbol_of(D_FULL, 0, A_NONE);
    host_arm_hold = 2;
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_shadow_wait", 2 * TONES, 2, -1, 0, 1, WAIT_UNIT);

    // A stream that stops without tlast after tone 4 of symbol 1. Tone 5 times out, the rest of the ppdu takes
    // zero bytes, and the beats the host sends for symbol 2 after the arming are dropped as heads of the flushed
    // ppdu.
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    host_tlast = 1'b0;
    host_symbol_of(D_FULL, 0, A_SHORT, 5);
    host_arm_hold = 2;
    good_symbols(1);
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_mid_symbol", 2 * TONES + 5, 2, -1, 0, 1, WAIT_UNIT);

    // the head held for 1,500 cycles by output stalls, which count toward the limit as well
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    stall_id = next_data_id;
    stall_cycles = 1500;
    ppdu_without_stream(C_NONE, 1);
    host_arm_hold = 2;
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_in_stall", 2 * TONES, 1, -1, 0, 1, WAIT_UNIT);

    // The start's own a priori beat taken in the cycle before its last head cycle within the limit, so the slice
    // decides it in that last cycle and no time-out happens. A beat taken in a cycle is seen from the next one.
    stalls_allowed = 1'b0;
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    begin_ppdu(C_NONE);
    release_data_id = next_data_id;
    ap_release_id   = next_ap_id;
    ap_release_wait = WAIT_UNIT - 2;
    good_symbols(1);
    run_all_timings("ap_beat_at_limit", 2 * TONES, 0);

    // the same beat one cycle later: the start times out and the beats of its ppdu are discarded or dropped
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    begin_ppdu(C_NONE);
    release_data_id = next_data_id;
    ap_release_id   = next_ap_id;
    ap_release_wait = WAIT_UNIT - 1;
    good_symbols(1);
    host_arm_hold = 2;
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("ap_beat_after_limit", 2 * TONES, 1, -1, 0, 1, WAIT_UNIT);
    stalls_allowed = 1'b1;

    // With AP_WAIT 0 the start waits 5,000 cycles for its own beat without a time-out and joins it.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    begin_ppdu(C_NONE);
    release_data_id = next_data_id;
    ap_release_id   = next_ap_id;
    ap_release_wait = 5000;
    good_symbols(1);
    run_all_timings("no_limit_long_wait", 2 * TONES, 0);

    // A start waits 1,500 cycles at the data head with no limit active. The commit written while it waits brings
    // AP_WAIT 1 from the shadow register, below the count, so the next cycle that counts times out.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    begin_ppdu(C_HEAD, 1'b1, 1500, 1);
    host_symbol_of(D_FULL, 0, A_NONE);
    host_arm_hold = 2;
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("limit_lowered", 2 * TONES, 1, -1, 0, 1, -1);

    // A stream that runs 1,300 beats past its ppdu's data. The next start waits while those heads are dropped
    // below it one a cycle, and every such cycle counts, so it times out after 1,024 cycles with the slice never
    // empty when the source keeps up. The rest of the stream keeps the port flushing after the arming write
    // until the source pauses.
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    for (int index = 0; index < 1300; index++) push_ap(host_ppdu, 1 + index / TONES, index % TONES);
    ppdu_without_stream(C_NONE, 1);
    host_arm_hold = 2;
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_dropped_heads", 2 * TONES, 1, -1, 0, 1, WAIT_UNIT);

    // A start times out at 1,024 cycles and a stall holds it to 1,500. AP_ARM alone is written at 1,200, its
    // ppdu's beats come after the flush has ended and wait in the slice as later, and once the timed-out start
    // is taken with zero bytes they are dropped as heads of the flushed ppdu.
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    begin_ppdu(C_NONE);
    stall_id = next_data_id;
    stall_cycles = 1500;
    arm_at_wait = 1200;
    host_arm_hold = 2;
    good_symbols(1);
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_stalled_across_arm", 2 * TONES, 1, -1, 0, 1, WAIT_UNIT);

    // A stream cut by the reset is presented before the port is armed. Its beats are taken at one a cycle and
    // discarded, so ppdu 0 joins the beats of its own stream with the same tags.
    new_plan();
    host_arm_hold = 0;
    stale_first   = next_ap_id;
    ap_symbol(A_GOOD, 0, 0);
    stale_last = next_ap_id;
    host_arm_hold = 1;
    begin_ppdu(C_IDLE);
    good_symbols(2);
    begin_ppdu(C_NONE);
    good_symbols(1);
    run_all_timings_without("reset_flush", 3 * TONES, 0, stale_first, stale_last);

    // After a time-out, the ppdu start accepted in the cycle of the arming write still belongs to the flushed
    // ppdu and takes zero bytes. Its beats, sent after the flush, are dropped as heads of the flushed ppdu, and
    // the next ppdu start joins again.
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    ppdu_without_stream(C_NONE, 1);
    host_arm_hold = 2;
    begin_ppdu(C_SAME);
    host_symbol_of(D_FULL, 0, A_GOOD);
    begin_ppdu(C_NONE);
    good_symbols(1);
    run_all_timings("arm_with_ppdu_start", 2 * TONES, 2, -1, 0, 1, WAIT_UNIT);

    // An arming write in the cycle of a time-out finds the port not flushing and is lost. The port goes on
    // flushing through the next ppdu, and a later arming write ends the flush.
    new_plan();
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    ppdu_without_stream(C_TIMEOUT, 1);
    host_arm_hold = 2;
    begin_ppdu(C_NONE);
    good_symbols(1);
    begin_ppdu(C_IDLE);
    good_symbols(1);
    run_all_timings("timeout_at_arm", 2 * TONES, 2, -1, 0, 1, WAIT_UNIT, 1);

    // An ordinary symbol start times out, and the host arms the port before the next symbol of the same ppdu,
    // which stays flushed, and the beats of the flushed symbol are dropped as heads of the flushed ppdu. An old
    // stream of ppdu 9 keeps coming across the first arming write, so that flush ends only once the stream pauses.
    new_plan();
    host_arm_hold = 0;
    commit_with_stale = 1'b1;
    for (int index = 0; index < 40; index++) push_ap(9, index / TONES, index % TONES);
    host_arm_hold = 1;
    begin_ppdu(C_IDLE, 1'b1, 0, 1);
    good_symbols(1);
    host_symbol_of(D_FULL, 0, A_NONE);
    host_arm_hold = 2;
    pause_index   = plan_data.size();
    host_symbol_of(D_FULL, 0, A_GOOD);
    plan_data[pause_index].commit = C_IDLE;
    plan_data[pause_index].enable = 1'b1;
    begin_ppdu(C_NONE);
    good_symbols(1);
    run_all_timings("flushed_symbol_after_arm", 2 * TONES, 2, -1, 0, 1, WAIT_UNIT);

    // A stale beat of symbol 0 ahead of symbol 1's own beats. The data port pauses until both sit in the slice,
    // so the start drops the stale beat and joins its own in one cycle.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    push_ap(host_ppdu, 0, TONES - 3);
    pause_index = plan_data.size();
    good_symbols(2);
    run_all_timings("stale_then_own", 3 * TONES, 0, pause_index, 20);

    // two stale beats fill the slice, both are dropped in one cycle, and the own beat is taken in the next
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    push_ap(host_ppdu, 0, TONES - 3);
    push_ap(host_ppdu, 0, TONES - 2);
    pause_index = plan_data.size();
    good_symbols(2);
    run_all_timings("two_stale", 3 * TONES, 0, pause_index, 20);

    // a stale beat ahead of a beat above the start, which loses its own: one drop and zero bytes in one cycle
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    push_ap(host_ppdu, 0, TONES - 3);
    pause_index = plan_data.size();
    host_symbol_of(D_FULL, 0, A_LOST, 0);
    good_symbols(1);
    run_all_timings("stale_then_above", 3 * TONES - 1, 1, pause_index, 20);

    // The a priori beat of the last tone of ppdu 0 is held back, so that tone waits in the data slice while the
    // marked start of ppdu 1 waits at the port. Claims wait with the start, which swaps once the tone leaves.
    new_plan();
    begin_ppdu(C_IDLE);
    release_data_id = next_data_id + TONES - 1;
    ap_release_id   = next_ap_id + TONES - 1;
    ap_release_wait = 12;
    good_symbols(1);
    begin_ppdu(C_NONE);
    good_symbols(2);
    holds_before = total_marked_waits;
    run_all_timings("swap_behind_tail", 3 * TONES, 0);
    check(total_marked_waits - holds_before >= 3 * 10, "claims not held while the marked start waited");
    check(total_tail_holds == 0, "a tone waited in the data slice for a bank that is no longer active");

    // The start of symbol 1 is sent twice, so the copy cuts in with equal fields and zeroes its symbol. Two tones
    // later the start of symbol 2 cuts that symbol short. It lies above, so it is joined from tone 1 on.
    new_plan();
    begin_ppdu(C_IDLE);
    good_symbols(1);
    push_data(1'b1, 1'b0, 1'b0, host_ppdu, 1);
    push_data(1'b1, 1'b0, 1'b0, host_ppdu, 1);
    push_data(1'b0, 1'b0, 1'b0, host_ppdu, 1);
    push_data(1'b0, 1'b0, 1'b0, host_ppdu, 1);
    ap_symbol(A_GOOD, host_ppdu, 1);
    host_symbol = 2;
    good_symbols(2);
    run_all_timings("zeroed_then_above_cut_in", 2 * TONES + 1 + TONES - 1, 2);

    run_full_rate();

    // random mixes
    for (int index = 0; index < RANDOM_CASES; index++) begin
      random_plan(RANDOM_PPDUS);
      run_all_timings($sformatf("random_%0d", index));
    end

    run_reset_in_traffic(T_LEVEL);
    run_reset_in_traffic(T_LATE);
    run_reset_forgets_last();

    sources_off = 1'b1;
    reset_dut();
    $display("%0d cases, %0d tones, %0d joins, %0d events, %0d drops", cases_run, total_tones, total_joins,
             total_events, total_drops);
    check(cases_run == DIRECTED_CASES * 3 + RANDOM_CASES * 3 + 4, "not every case ran");
    check(total_timeout_pushes > 0, "no time-out emptied the slice with a beat taken in its cycle");
    check(total_arm_waits > 0, "no arming write waited for the a priori port to go idle");
    check(total_drop_joins > 0, "no cycle dropped a stale beat and joined the own beat behind it");
    check(total_double_drops > 0, "no cycle dropped both entries of the a priori slice");
    check(total_drop_zeros > 0, "no cycle dropped a stale beat and gave zero bytes from the beat behind it");
    check(total_stall_before_ap > 0, "no a priori beat presented in the cycle after a stall to a waiting head");
    check(total_marked_waits > 0, "no marked start waited at the data port");
    check(latency_checks > total_tones / 2, $sformatf(
          "decision cycle checked on %0d tones of %0d", latency_checks, total_tones));
    $display("%0d decision cycles checked, %0d drop-and-join, %0d double drops, %0d drop-and-zero cycles",
             latency_checks, total_drop_joins, total_double_drops, total_drop_zeros);
    $display("%0d a priori beats after a stall to a waiting head, %0d cycles of claim hold behind a swap",
             total_stall_before_ap, total_tail_holds);
    $display("%0d cycles with a marked start waiting at the data port", total_marked_waits);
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
