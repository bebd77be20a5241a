module chstore_env
  import hsd_pkg::*;
#(
    parameter string NAME = "small",
    parameter int TONES = 64,
    parameter int QR_DELAY = 300,
    parameter longint unsigned SEED = 1,
    parameter int SOAK_CYCLES = 20000,
    parameter int SET_START_PERMILLE = 30
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam longint READY_BY = 4;
  localparam int WAIT_LIMIT = QR_DELAY + 12;
  // qr depth from its input valid to its output valid, and the data wait bound of the interface
  localparam int QR_DEPTH = QR_DELAY + 1;
  localparam int WAIT_BOUND = QR_DEPTH + 8;

  // dut ports
  logic rst_n;
  logic ch_tvalid;
  logic ch_tready;
  logic [CH_TDATA_W-1:0] ch_tdata;
  logic [CH_TUSER_W-1:0] ch_tuser;
  logic ch_tlast;
  logic data_tvalid;
  logic data_tready;
  logic [DATA_TDATA_W-1:0] data_tdata;
  logic [DATA_TUSER_W-1:0] data_tuser;
  logic data_tlast;
  logic sqr_in_valid;
  logic [N_RX*N_STREAM*CPLX_W-1:0] sqr_in_h;
  logic [NV_W-1:0] sqr_in_nv;
  logic [SQR_TAG_W-1:0] sqr_in_tag;
  logic sqr_out_valid;
  record_t sqr_out_record;
  logic [SQR_TAG_W-1:0] sqr_out_tag;
  logic ru_read_enable;
  logic [RU_IDX_W-1:0] ru_read_address;
  ru_entry_t ru_read_data;
  ru_entry_t [1:0] ru_head;
  logic ru_copy_valid;
  logic [GAIN_W-1:0] gain;
  logic [CLIP_W-1:0] clip;
  logic stall_r;
  logic freeze;
  logic job_valid;
  tone_job_t job;
  tone_tag_t tag;
  logic symbol_start;
  logic ppdu_start_accept;
  logic data_framing_error;
  logic channel_framing_error;
  logic set_done;
  logic swap;
  logic missing_channel;
  logic ap_tready;
  logic ap_framing_error;
  logic ap_write;
  logic [AP_SLOT_W-1:0] ap_write_slot;
  logic [AP_TDATA_W-1:0] ap_write_data;
  logic [1:0][2:0] bank_state;
  logic active_bank;
  localparam int PAIR_W = $clog2(TONES / 2);
  localparam int COUNT_W = $clog2(TONES / 2 + 1);
  logic claim;
  logic [1:0] discard;
  logic swap_request;
  logic active_next;
  logic [1:0] live_next;
  logic [1:0][COUNT_W-1:0] pairs_next;
  logic backlog_next;
  logic claim_bank;
  logic [1:0] bank_live;
  logic [1:0][COUNT_W-1:0] pairs_written;
  logic write_backlog;
  logic read_enable;
  logic read_bank;
  logic [PAIR_W-1:0] read_pair;
  logic read_enable_next;
  logic read_bank_next;
  logic [PAIR_W-1:0] read_pair_next;
  logic result_take;
  logic result_odd;
  record_t record;

  hsd_ingress #(
      .TONE_COUNT(TONES)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_ch_tvalid            (ch_tvalid),
      .o_ch_tready            (ch_tready),
      .i_ch_tdata             (ch_tdata),
      .i_ch_tuser             (ch_tuser),
      .i_ch_tlast             (ch_tlast),
      .i_data_tvalid          (data_tvalid),
      .o_data_tready          (data_tready),
      .i_data_tdata           (data_tdata),
      .i_data_tuser           (data_tuser),
      .i_data_tlast           (data_tlast),
      .i_ap_tvalid            (1'b0),
      .o_ap_tready            (ap_tready),
      .i_ap_tdata             ('0),
      .i_ap_tkeep             ('0),
      .i_ap_tuser             ('0),
      .i_ap_tlast             (1'b0),
      .o_sqr_valid            (sqr_in_valid),
      .o_sqr_h                (sqr_in_h),
      .o_sqr_nv               (sqr_in_nv),
      .o_sqr_tag              (sqr_in_tag),
      .o_claim                (claim),
      .o_discard              (discard),
      .o_swap_request         (swap_request),
      .i_swap                 (swap),
      .i_claim_bank           (claim_bank),
      .i_active_bank          (active_bank),
      .i_bank_live            (bank_live),
      .i_pairs_written        (pairs_written),
      .i_write_backlog        (write_backlog),
      .i_active_next          (active_next),
      .i_live_next            (live_next),
      .i_pairs_next           (pairs_next),
      .i_backlog_next         (backlog_next),
      .o_read_enable          (read_enable),
      .o_read_bank            (read_bank),
      .o_read_pair            (read_pair),
      .o_read_enable_next     (read_enable_next),
      .o_read_bank_next       (read_bank_next),
      .o_read_pair_next       (read_pair_next),
      .o_result_take          (result_take),
      .o_result_odd           (result_odd),
      .i_record               (record),
      .o_ru_read_enable       (ru_read_enable),
      .o_ru_read_address      (ru_read_address),
      .i_ru_read_data         (ru_read_data),
      .i_ru_head              (ru_head),
      .i_ru_copy_valid        (ru_copy_valid),
      .i_gain                 (gain),
      .i_clip                 (clip),
      .i_ap_enable            (1'b0),
      .i_ap_enable_shadow     (1'b0),
      .i_ap_gain              (gain[GAIN_A_W-1:0]),
      .i_commit_pending       (commit_pending),
      .i_ap_enable_next       (1'b0),
      .i_ap_enable_shadow_next(1'b0),
      .i_commit_pending_next  (1'b0),
      .i_ap_wait              ('0),
      .i_ap_wait_shadow       ('0),
      .i_ap_arm               (1'b0),
      .i_stall                (stall_now),
      .i_stall_r              (stall_r),
      .i_freeze               (freeze),
      .o_job_valid            (job_valid),
      .o_job                  (job),
      .o_tag                  (tag),
      .o_symbol_start         (symbol_start),
      .o_ppdu_start_accept    (ppdu_start_accept),
      .o_data_framing_error   (data_framing_error),
      .o_channel_framing_error(channel_framing_error),
      .o_set_done             (set_done),
      .o_missing_channel      (missing_channel),
      .o_ap_framing_error     (ap_framing_error),
      .o_ap_write             (ap_write),
      .o_ap_write_slot        (ap_write_slot),
      .o_ap_write_data        (ap_write_data)
  );

  hsd_chstore #(
      .TONE_COUNT(TONES)
  ) u_store (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_claim           (claim),
      .i_discard         (discard),
      .i_swap_request    (swap_request),
      .o_swap            (swap),
      .o_claim_bank      (claim_bank),
      .o_active_bank     (active_bank),
      .o_bank_live       (bank_live),
      .o_pairs_written   (pairs_written),
      .o_bank_state      (bank_state),
      .o_active_next     (active_next),
      .o_live_next       (live_next),
      .o_pairs_next      (pairs_next),
      .i_write_valid     (sqr_out_valid),
      .i_write_bank      (sqr_out_tag[TONE_W]),
      .i_write_tone      (sqr_out_tag[TONE_W-1:0]),
      .i_write_record    (sqr_out_record),
      .o_write_backlog   (write_backlog),
      .o_backlog_next    (backlog_next),
      .i_read_enable     (read_enable),
      .i_read_bank       (read_bank),
      .i_read_pair       (read_pair),
      .i_read_enable_next(read_enable_next),
      .i_read_bank_next  (read_bank_next),
      .i_read_pair_next  (read_pair_next),
      .i_result_take     (result_take),
      .i_result_odd      (result_odd),
      .i_freeze          (freeze),
      .o_record          (record)
  );

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // random numbers, one stream per process so the order of processes does not matter
  function automatic int unsigned draw(inout longint unsigned state, input int unsigned range);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return range == 0 ? 0 : int'(state % longint'(range));
  endfunction

  function automatic logic [31:0] draw_word(inout longint unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state[47:16];
  endfunction

  function automatic logic [63:0] mix(input longint unsigned value);
    longint unsigned x = value + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // channel beat of a set and tone, set id and tone are readable from it
  localparam int BEAT_CHUNKS = (CH_TDATA_W + 63) / 64;

  function automatic logic [CH_TDATA_W-1:0] channel_beat(input int set_id, input int tone);
    logic [BEAT_CHUNKS*64-1:0] bits;
    for (int chunk = 0; chunk < BEAT_CHUNKS; chunk++) begin
      bits[chunk*64+:64] = mix({32'(set_id), 20'(tone), 12'(chunk)});
    end
    bits[15:0]  = 16'(set_id);
    bits[27:16] = 12'(tone);
    return bits[CH_TDATA_W-1:0];
  endfunction

  // the qr stand-in maps a beat to a record that differs for every set and tone
  function automatic record_t qr_record(input logic [CH_TDATA_W-1:0] beat);
    logic [REC_W-1:0] bits;
    bits = REC_W'({beat[399:344] ^ 56'h5a_c3_96_3c_a5_69_f0, ~beat, beat});
    return record_t'(bits);
  endfunction

  // checks
  task automatic pass();
    passed++;
  endtask

  task automatic fail(input string what);
    failed++;
    $error("%s cycle %0d: %s", NAME, cycle, what);
  endtask


  // stimulus commands
  typedef struct {
    int set_id;
    int length;
    bit first;
    int tlast_at;
    longint not_before;
    int gap_percent;
  } set_command_t;

  typedef struct {
    bit start;
    bit mark;
    bit ppdu;
    int length;
    int tlast_at;
    longint not_before;
    int gap_percent;
    int skip_percent;
    int stall_offset;
  } symbol_command_t;

  set_command_t set_queue[$];
  symbol_command_t symbol_queue[$];
  longint stall_at[$];
  int next_set_id;
  bit random_channel;
  bit random_data;
  bit random_errors;
  int stall_percent;
  int channel_gap_percent;
  int data_gap_percent;
  bit commit_enable;
  bit degenerate_tables;
  bit staircase_tables;
  bit low_tables;
  bit storm;

  // channel driver
  longint unsigned channel_rng;
  bit channel_busy;
  set_command_t channel_command;
  int channel_index;

  function automatic set_command_t random_set();
    set_command_t command;
    int kind = draw(channel_rng, 100);
    command.set_id = next_set_id;
    next_set_id = next_set_id % 60000 + 1;
    command.first = 1'b1;
    command.length = TONES;
    command.tlast_at = TONES - 1;
    command.not_before = 0;
    command.gap_percent = draw(channel_rng, 2) == 0 ? 0 : channel_gap_percent;
    if (random_errors && kind < 4) begin
      command.length   = 1 + draw(channel_rng, TONES - 1);
      command.tlast_at = command.length - 1;
    end else if (random_errors && kind < 7) begin
      command.length   = 1 + draw(channel_rng, TONES - 1);
      command.tlast_at = -1;
    end else if (random_errors && kind < 9) begin
      command.length   = TONES + 1 + draw(channel_rng, 3);
      command.tlast_at = draw(channel_rng, 2) == 0 ? -1 : command.length - 1;
    end else if (random_errors && kind < 11) begin
      command.first = 1'b0;
      command.length = 1 + draw(channel_rng, 4);
      command.tlast_at = -1;
    end
    return command;
  endfunction

  always @(posedge clk) begin
    if (ch_tvalid && ch_tready) begin
      channel_index++;
      if (channel_index == channel_command.length) begin
        channel_busy = 1'b0;
      end
    end
    if (!(ch_tvalid && !ch_tready)) begin
      if (!channel_busy && set_queue.size() > 0) begin
        channel_command = set_queue.pop_front();
        channel_busy = 1'b1;
        channel_index = 0;
      end else if (!channel_busy && random_channel && draw(channel_rng, 1000) < SET_START_PERMILLE) begin
        channel_command = random_set();
        channel_busy = 1'b1;
        channel_index = 0;
      end
      if (channel_busy && cycle + 1 >= channel_command.not_before && draw(
              channel_rng, 100
          ) >= channel_command.gap_percent) begin
        ch_tvalid <= 1'b1;
        ch_tdata  <= channel_beat(channel_command.set_id, channel_index);
        ch_tuser  <= CH_TUSER_W'(channel_command.first && channel_index == 0);
        ch_tlast  <= channel_index == channel_command.tlast_at;
      end else begin
        ch_tvalid <= 1'b0;
        ch_tdata  <= {CH_TDATA_W{1'bx}};
      end
    end
  end

  // data driver
  longint unsigned data_rng;
  bit data_busy;
  symbol_command_t data_command;
  int data_index;
  logic [PHASE_W-1:0] data_phase;
  logic [SLOPE_W-1:0] data_slope;

  function automatic symbol_command_t random_symbol();
    symbol_command_t command;
    int kind = draw(data_rng, 100);
    command.start = 1'b1;
    command.mark = draw(data_rng, 100) < 25;
    command.ppdu = command.mark && draw(data_rng, 100) < 40;
    command.length = TONES;
    command.tlast_at = TONES - 1;
    command.not_before = 0;
    command.gap_percent = draw(data_rng, 2) == 0 ? 0 : data_gap_percent;
    command.skip_percent = draw(data_rng, 100) < 50 ? 0 : 20;
    command.stall_offset = -1;
    if (random_errors && kind < 3) begin
      command.length   = 1 + draw(data_rng, TONES - 1);
      command.tlast_at = command.length - 1;
    end else if (random_errors && kind < 6) begin
      command.length   = 1 + draw(data_rng, TONES - 1);
      command.tlast_at = -1;
    end else if (random_errors && kind < 8) begin
      command.length   = TONES + draw(data_rng, 3);
      command.tlast_at = draw(data_rng, 2) == 0 ? -1 : command.length - 1;
    end else if (random_errors && kind < 10) begin
      command.start = 1'b0;
      command.length = 1 + draw(data_rng, 4);
      command.tlast_at = draw(data_rng, 2) == 0 ? -1 : 0;
    end else if (random_errors && kind < 12) begin
      command.length   = 1 + draw(data_rng, 3);
      command.tlast_at = -1;
    end
    return command;
  endfunction

  always @(posedge clk) begin
    logic [DATA_TUSER_W-1:0] user;
    if (data_tvalid && data_tready) begin
      data_index++;
      if (data_index == data_command.length) begin
        data_busy = 1'b0;
      end
    end
    if (!(data_tvalid && !data_tready)) begin
      if (!data_busy && symbol_queue.size() > 0) begin
        data_command = symbol_queue.pop_front();
        data_busy = 1'b1;
        data_index = 0;
      end else if (!data_busy && random_data && draw(data_rng, 100) < 20) begin
        data_command = random_symbol();
        data_busy = 1'b1;
        data_index = 0;
      end
      if (data_busy && cycle + 1 >= data_command.not_before && (data_index == 0 || draw(
              data_rng, 100
          ) >= data_command.gap_percent)) begin
        if (data_index == TONES - 4 && data_command.stall_offset >= 0) begin
          stall_at.push_back(cycle + 1 + longint'(data_command.stall_offset));
        end
        if (data_index == 0) begin
          data_phase = PHASE_W'(draw(data_rng, 65536));
          data_slope = SLOPE_W'(draw(data_rng, 65536));
        end
        user = DATA_TUSER_W'({draw_word(data_rng), draw_word(data_rng)} >> (64 - DATA_TUSER_W));
        user[DU_SKIP] = draw(data_rng, 100) < data_command.skip_percent;
        if (data_index == 0) begin
          user[DU_START] = data_command.start;
          if (data_command.start) begin
            user[DU_MARK] = data_command.mark;
            user[DU_PPDU] = data_command.ppdu;
            user[DU_PHASE+:PHASE_W] = data_phase;
            user[DU_SLOPE+:SLOPE_W] = data_slope;
          end
        end else begin
          user[DU_START] = 1'b0;
        end
        data_tvalid <= 1'b1;
        data_tdata  <= {$urandom, $urandom, $urandom};
        data_tuser  <= user;
        data_tlast  <= data_index == data_command.tlast_at;
      end else begin
        data_tvalid <= 1'b0;
        data_tdata  <= {DATA_TDATA_W{1'bx}};
      end
    end
  end

  // output stalls, seen as ready one cycle later and as a freeze four cycles later
  longint unsigned stall_rng;
  logic stall_now;
  logic [2:0] freeze_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_now   <= 1'b0;
      stall_r     <= 1'b0;
      freeze_line <= '0;
      freeze      <= 1'b0;
    end else begin
      stall_r     <= stall_now;
      freeze_line <= {freeze_line[1:0], stall_now};
      freeze      <= freeze_line[2];
      stall_now   <= draw(stall_rng, 1000) < 10 * stall_percent || (stall_at.size() > 0 && stall_at[0] <= cycle + 1);
      while (stall_at.size() > 0 && stall_at[0] <= cycle + 1) begin
        void'(stall_at.pop_front());
      end
    end
  end

  // qr stand-in, a fixed delay
  typedef struct packed {
    logic                            valid;
    logic [SQR_TAG_W-1:0]            tag;
    logic [N_RX*N_STREAM*CPLX_W-1:0] h;
    logic [NV_W-1:0]                 nv;
  } qr_slot_t;

  typedef struct {
    int                    set_id;
    int                    tone;
    logic [CH_TDATA_W-1:0] beat;
    longint                accepted;
  } forward_t;

  qr_slot_t qr_line[QR_DELAY];
  int qr_pointer;
  forward_t forwarded[$];
  int arrival[int][];
  logic [CH_TDATA_W-1:0] set_beats[int][];
  int model_sets;

  // register block stand-in
  ru_entry_t ru_table[2][RU_ENTRIES];
  logic ru_active;
  logic [1:0] ru_valid;
  logic [GAIN_W-1:0] gain_shadow;
  logic [CLIP_W-1:0] clip_shadow;
  logic commit_pending;
  longint commit_cycle;
  longint last_apply;
  longint unsigned host_rng;
  int commit_requests;
  int commit_served;

  function automatic ru_entry_t random_entry(input int index);
    ru_entry_t entry;
    entry = ru_entry_t'({draw_word(host_rng), draw_word(host_rng)});
    entry.reserved = '0;
    entry.first_tone = TONE_W'(draw(host_rng, TONES));
    entry.active = draw(host_rng, 100) < 80;
    entry.last = draw(host_rng, 100) < 4;
    if (index == 1) begin
      entry.first_tone = degenerate_tables ? '0 : TONE_W'(1 + draw(host_rng, TONES - 1));
    end
    if (staircase_tables && index > 0) begin
      entry.first_tone = TONE_W'(index - 1);
      entry.last = index == RU_ENTRIES - 1;
    end
    if (low_tables && index > 0) begin
      entry.first_tone = TONE_W'(draw(host_rng, 4));
    end
    return entry;
  endfunction

  // entries 0 and 1 of the active copy
  assign ru_head = {ru_table[ru_active][1], ru_table[ru_active][0]};

  // spec model
  logic [1:0] model_live;
  int model_owner[2];
  logic model_active;
  bit channel_in_set;
  int channel_tone;
  int channel_set;
  logic [AP_SLOT_W-1:0] ap_slot;
  bit ap_write_due;
  logic [AP_SLOT_W-1:0] ap_write_due_slot;
  logic channel_bank;
  bit data_in_symbol;
  int data_tone;
  int walk_index;
  longint symbol_accept;
  logic [SYMCNT_W-1:0] symbol_number;
  logic [SYMCNT_W-1:0] symbol_next;
  logic [PHASE_W-1:0] symbol_phase;
  logic [SLOPE_W-1:0] symbol_slope;
  longint recent_data_error;

  typedef struct {
    longint    accepted;
    tone_job_t job;
    tone_tag_t tag;
    int        walk;
    logic      copy;
    bit        copy_valid;
  } expect_t;

  expect_t expected[$];

  // the tone in the data slice, with the events it raises when it leaves
  typedef struct {
    expect_t entry;
    longint  accepted;
    bit      start;
    bit      ppdu;
    bit      missing;
    bit      data_error;
  } pending_t;

  pending_t pending[$];
  longint unsigned seed_offset;

  longint mark_presented;

  // channel slice and data readiness as the model sees them
  typedef struct {
    logic [CH_TDATA_W-1:0] data;
    bit                    first;
    bit                    last;
    longint                port_cycle;
    bit                    seen;
  } slice_entry_t;

  slice_entry_t model_slice[$];
  int model_slice_count;
  bit pair_ready_must;
  bit pair_ready_may;
  bit refused_before;
  bit pair_ready_before;
  bit even_channel;
  longint port_accept[int][];
  longint cut_accept[int];
  longint presented_at;
  int presented_owner;
  int excused;
  int max_data_wait;
  int start_window_tones;
  int claims_held;
  int swap_holds;
  int one_beat_held;
  int one_beat_sets;
  int walk_end_tones;
  int starts_unwritten;
  int short_lengths[] = '{1, 2, 5, 17, QR_DELAY / 2};
  int full_slice_holds;

  // pair p of a bank readable for a decision taken now: possible two cycles after its odd record leaves the qr,
  // certain after READY_BY cycles unless pairs wait in the buffer
  task automatic pair_window(input logic bank, input int pair, output bit sure, output bit maybe);
    longint arrived;
    if (!model_live[bank]) begin
      sure  = 1'b1;
      maybe = 1'b1;
      return;
    end
    arrived = pair_arrival(model_owner[bank], 2 * pair);
    maybe = arrived >= 0 && cycle >= arrived + 2;
    sure = arrived >= 0 && cycle >= arrived + READY_BY && !write_backlog;
  endtask
  int max_swap_wait;
  int last_swap_wait;
  int backlog_cycles;
  int swaps_seen;
  int waits_seen;
  int no_channel_tones;
  int tones_checked;
  int tight_walks;
  int tight_commits;
  int chained_commits;

  // ru fields of a tone at a walk position
  function automatic void set_ru_fields(inout expect_t entry);
    ru_entry_t ru;
    ru = entry.copy_valid ? ru_table[entry.copy][entry.walk] : '0;
    for (int lane = 0; lane < N_STREAM; lane++) begin
      entry.job.lane_valid[lane] = !entry.tag.skip && ru.active && lane <= int'(ru.streams_minus_one);
    end
    entry.job.streams_minus_one = ru.streams_minus_one;
    entry.job.modulation = ru.modulation;
    entry.tag.ru_index = entry.copy_valid ? RU_IDX_W'(entry.walk) : '0;
    entry.tag.lane_valid = entry.job.lane_valid;
    entry.tag.user = ru.user;
  endfunction

  function automatic longint pair_arrival(input int set_id, input int tone);
    if (!arrival.exists(set_id)) begin
      return -1;
    end
    return arrival[set_id][tone|1];
  endfunction

  function automatic logic [2:0] allowed_state(input int bank, input bit complete);
    if (!model_live[bank]) begin
      return 3'd0;
    end
    if (model_active == bank[0]) begin
      return complete ? 3'd3 : 3'd4;
    end
    return complete ? 3'd2 : 3'd1;
  endfunction

  task automatic model_reset();
    model_live = '0;
    model_owner[0] = -1;
    model_owner[1] = -1;
    model_active = 1'b0;
    channel_in_set = 1'b0;
    channel_tone = 0;
    data_in_symbol = 1'b0;
    data_tone = 0;
    walk_index = 0;
    symbol_accept = -1000;
    symbol_number = '0;
    symbol_next = '0;
    ap_slot = '0;
    ap_write_due = 1'b0;
    pending.delete();
    expected.delete();
    forwarded.delete();
    for (int slot = 0; slot < QR_DELAY; slot++) begin
      qr_line[slot].valid = 1'b0;
    end
    ru_active <= 1'b0;
    ru_valid <= '0;
    gain <= 16'h0400;
    clip <= 7'h7f;
    ru_copy_valid <= 1'b0;
    commit_pending <= 1'b0;
    sqr_out_valid <= 1'b0;
    mark_presented = -1;
    model_slice.delete();
    model_slice_count = 0;
    pair_ready_must = 1'b1;
    pair_ready_may = 1'b1;
    refused_before = 1'b0;
    pair_ready_before = 1'b1;
    even_channel = 1'b0;
    presented_at = -1;
  endtask

  always @(posedge clk) begin
    bit data_accept;
    bit channel_accept;
    bit start;
    bit marked;
    bit ppdu;
    bit is_tone;
    int tone;
    bit do_swap;
    logic bank;
    int set_id;
    bit channel;
    bit apply;
    logic copy;
    bit copy_valid;
    logic [GAIN_W-1:0] tone_gain;
    logic [CLIP_W-1:0] tone_clip;
    bit expect_missing;
    bit expect_data_error;
    bit expect_start;
    bit expect_ppdu;
    bit leave;
    pending_t left_tone;
    pending_t waiting;
    bit expect_channel_error;
    bit expect_set_done;
    bit first;
    bit in_frame;
    bit length_error;
    bit backlog;
    expect_t entry;
    qr_slot_t slot;
    longint last_arrival;
    bit surely_complete;
    bit surely_open;
    bit pair_ready;
    bit hold_now;
    bit sure;
    bit maybe;
    bit held;
    bit cut;
    bit refused;
    bit expect_claim;
    bit continue_sure;
    bit continue_maybe;
    bit active_sure;
    bit active_maybe;
    bit other_sure;
    bit other_maybe;
    longint release_at;
    int data_wait;
    slice_entry_t head;

    if (!rst_n) begin
      model_reset();
      if (ch_tready) fail("channel ready in reset");
      else pass();
      if (data_tready) fail("data ready in reset");
      else pass();
    end else begin
      data_accept = data_tvalid && data_tready;
      channel_accept = ch_tvalid && ch_tready;

      // a priori side, disabled here: every accepted tone writes zeros to its slot one cycle later
      if (ap_write !== ap_write_due || ap_write_due && (ap_write_slot !== ap_write_due_slot || ap_write_data !== '0))
        fail(
            $sformatf(
            "a priori write %b slot %0d, expected %b slot %0d", ap_write, ap_write_slot, ap_write_due, ap_write_due_slot
            ));
      else pass();
      // no a priori beat is ever presented, so the slice stays empty and the port ready but after a stall
      if (ap_tready !== !stall_r || ap_framing_error !== 1'b0)
        fail("a priori port readiness differs from an empty slice outside the cycle after a stall");
      else pass();
      ap_write_due = 1'b0;
      backlog = write_backlog;
      if (backlog) backlog_cycles++;

      // status
      if (active_bank !== model_active) fail($sformatf("active bank %0d, expected %0d", active_bank, model_active));
      else pass();
      for (int b = 0; b < 2; b++) begin
        last_arrival = model_owner[b] < 0 ? -1 : pair_arrival(model_owner[b], TONES - 1);
        surely_complete = last_arrival >= 0 && cycle >= last_arrival + READY_BY;
        surely_open = last_arrival < 0 || cycle < last_arrival + 2;
        if (surely_complete && bank_state[b] !== allowed_state(
                b, 1'b1
            ) || surely_open && bank_state[b] !== allowed_state(
                b, 1'b0
            ) || bank_state[b] !== allowed_state(
                b, 1'b1
            ) && bank_state[b] !== allowed_state(
                b, 1'b0
            )) begin
          fail($sformatf(
               "bank %0d state %0d, set %0d, last pair arrived in cycle %0d",
               b,
               bank_state[b],
               model_owner[b],
               last_arrival
               ));
        end else pass();
      end

      // readiness decided in the cycle before, from the state the model had then
      pair_ready = u_dut.u_data.pair_ready_r;
      if (pair_ready_must && !pair_ready) fail("data readiness low although the pair the next beat needs is written");
      else if (!pair_ready_may && pair_ready)
        fail("data readiness high before the pair the next beat needs is written");
      else pass();
      if (data_tready !== (pair_ready && !stall_r && !backlog))
        fail("data ready is not readiness without stall or backlog");
      else pass();
      if (ch_tready !== (model_slice_count != 2))
        fail($sformatf("channel ready %0d with %0d beats in the slice", ch_tready, model_slice_count));
      else pass();
      hold_now = refused_before && !pair_ready_before ||
          data_tvalid && !data_accept && data_tuser[DU_START] && data_tuser[DU_MARK];
      if (u_dut.hold !== hold_now)
        fail("claim hold differs from a beat refused for its pair or a refused marked start");
      else pass();

      // data beat as the specification sees it
      start = data_tuser[DU_START];
      marked = start && data_tuser[DU_MARK];
      ppdu = marked && data_tuser[DU_PPDU];
      is_tone = start || data_in_symbol;
      tone = start ? 0 : data_tone;
      do_swap = marked && model_live[!model_active];
      bank = do_swap ? !model_active : model_active;
      set_id = model_owner[bank];
      if (!model_live[bank]) begin
        channel = 1'b0;
      end else if (start) begin
        // pair 0 written by now, the design decides inside the window the pair buffer allows
        pair_window(bank, 0, sure, maybe);
        channel = sure || maybe && u_dut.u_data.channel;
        if (data_accept && maybe && !sure) start_window_tones++;
      end else if (tone % 2 == 1) begin
        channel = even_channel;
      end else begin
        channel = 1'b1;
      end

      // wait of every data beat against the bound
      if (data_tvalid && presented_at < 0) begin
        presented_at = cycle;
        presented_owner = model_live[bank] ? model_owner[bank] : -1;
        excused = 0;
      end
      if (data_tvalid && (stall_r || backlog)) excused++;
      if (data_accept) begin
        release_at = presented_at;
        if (channel && is_tone && tone % 2 == 0 && port_accept.exists(set_id)) begin
          release_at = port_accept[set_id][tone|1];
        end else if (!channel && presented_owner >= 0 && cut_accept.exists(presented_owner)) begin
          release_at = cut_accept[presented_owner];
        end
        if (release_at < presented_at) release_at = presented_at;
        data_wait = int'(cycle - release_at) - excused;
        if (data_wait > max_data_wait) max_data_wait = data_wait;
        if (data_wait > WAIT_BOUND)
          fail($sformatf("data beat waited %0d cycles, more than %0d", data_wait, WAIT_BOUND));
        else pass();
        presented_at = -1;
      end
      if (data_tvalid && marked && mark_presented < 0) mark_presented = cycle;
      if (data_accept && start && data_in_symbol && model_live[bank] && !channel) starts_unwritten++;

      // The tone in the data slice leaves in the first cycle after its acceptance that does not follow a stall,
      // and a beat is taken only in a cycle in which the tone ahead leaves. Commits, the RU walk, the captured
      // registers and the tone's events belong to that cycle.
      leave = pending.size() > 0 && pending[0].accepted < cycle && !stall_r;
      if (data_accept && pending.size() > 0 && !leave) fail("data beat taken while the tone ahead stays");
      else pass();
      apply = leave && pending[0].ppdu && commit_pending && commit_cycle < cycle;
      copy = apply ? !ru_active : ru_active;
      copy_valid = apply ? 1'b1 : ru_valid[ru_active];
      tone_gain = apply ? gain_shadow : gain;
      tone_clip = apply ? clip_shadow : clip;
      expect_start = 1'b0;
      expect_ppdu = 1'b0;
      expect_missing = 1'b0;
      expect_data_error = 1'b0;
      if (leave) begin
        left_tone = pending.pop_front();
        entry = left_tone.entry;
        expect_start = left_tone.start;
        expect_ppdu = left_tone.ppdu;
        expect_missing = left_tone.missing;
        expect_data_error = left_tone.data_error;
        if (left_tone.start) walk_index = 0;
        // a tone that moved on every beat of its symbol, followed at once by the next start
        if (left_tone.start && expected.size() > 0 && expected[$].accepted == cycle - 2 &&
            longint'(expected[$].walk) == cycle - 1 - symbol_accept) begin
          tight_walks++;
          if (apply) tight_commits++;
        end
        if (left_tone.start) symbol_accept = cycle - 1;
        if (!ru_table[copy][walk_index].last && walk_index != RU_ENTRIES - 1 &&
            int'(entry.job.tone) >= int'(ru_table[copy][walk_index+1].first_tone)) begin
          walk_index++;
        end
        // the boundary takes the tone as one accepted in the cycle before it left
        entry.accepted = cycle - 1;
        entry.job.clip = tone_clip;
        entry.job.gain = tone_gain;
        entry.job.ap_gain = tone_gain[GAIN_A_W-1:0];
        entry.job.ap_slot = ap_slot;
        ap_write_due = 1'b1;
        ap_write_due_slot = ap_slot;
        ap_slot++;
        entry.walk = walk_index;
        entry.copy = copy;
        entry.copy_valid = copy_valid;
        set_ru_fields(entry);
        expected.push_back(entry);
        if (copy_valid && walk_index == RU_ENTRIES - 1) walk_end_tones++;
      end

      if (data_accept) begin
        if (marked) begin
          if (do_swap) begin
            last_swap_wait = int'(cycle - mark_presented);
            if (last_swap_wait > max_swap_wait) max_swap_wait = last_swap_wait;
            swaps_seen++;
          end
          mark_presented = -1;
        end
        if (do_swap) begin
          model_live[model_active] = 1'b0;
          model_owner[model_active] = -1;
          model_active = !model_active;
        end
        if (is_tone) begin
          waiting = '{default: '0};
          waiting.accepted = cycle;
          waiting.start = start;
          waiting.ppdu = ppdu;
          waiting.missing = marked && !do_swap || !channel;
          waiting.data_error = start && data_in_symbol || data_tlast != (tone == TONES - 1);
          if (waiting.data_error) recent_data_error = cycle;
          if (start) begin
            symbol_number = ppdu ? '0 : symbol_next;
            symbol_next   = symbol_number + 1'b1;
            symbol_phase  = data_tuser[DU_PHASE+:PHASE_W];
            symbol_slope  = data_tuser[DU_SLOPE+:SLOPE_W];
          end
          waiting.entry.job.record = channel ? qr_record(set_beats[set_id][tone]) : '0;
          waiting.entry.job.no_channel = !channel;
          waiting.entry.job.slope = symbol_slope;
          waiting.entry.job.phase = symbol_phase;
          waiting.entry.job.tone = TONE_W'(tone);
          waiting.entry.job.y = data_tdata;
          waiting.entry.job.ap_llr = '0;
          waiting.entry.tag.no_channel = !channel;
          waiting.entry.tag.ppdu_start = ppdu;
          waiting.entry.tag.symbol = symbol_number;
          waiting.entry.tag.tone = TONE_W'(tone);
          waiting.entry.tag.last_tone = data_tlast || tone == TONES - 1;
          waiting.entry.tag.skip = data_tuser[DU_SKIP];
          pending.push_back(waiting);
          if (!channel) no_channel_tones++;
          if (tone % 2 == 0) even_channel = channel;
          data_in_symbol = !waiting.entry.tag.last_tone;
          data_tone = tone + 1;
        end
      end

      // channel head, a first beat waits there while a swap or a data wait holds its claim
      expect_channel_error = 1'b0;
      expect_set_done = 1'b0;
      expect_claim = 1'b0;
      if (model_slice.size() > 0 && model_slice[0].port_cycle < cycle) begin
        head = model_slice[0];
        first = head.first;
        in_frame = first || channel_in_set;
        length_error = head.last != ((first ? 0 : channel_tone) == TONES - 1);
        held = first && (data_accept && do_swap || hold_now);
        cut = !head.seen && first && channel_in_set;
        expect_channel_error = !head.seen && (cut || in_frame && length_error);
        if (cut) begin
          cut_accept[channel_set] = head.port_cycle;
          if (!(!held && channel_bank == !model_active) && model_owner[channel_bank] == channel_set) begin
            model_live[channel_bank]  = 1'b0;
            model_owner[channel_bank] = -1;
          end
          channel_in_set = 1'b0;
        end
        if (held) begin
          model_slice[0].seen = 1'b1;
          claims_held++;
          if (data_accept && do_swap) swap_holds++;
          if (head.last) one_beat_held++;
        end else begin
          void'(model_slice.pop_front());
          if (first) begin
            expect_claim = 1'b1;
            if (head.last) one_beat_sets++;
            model_sets++;
            channel_set = model_sets;
            channel_bank = !model_active;
            channel_tone = 0;
            model_live[channel_bank] = 1'b1;
            model_owner[channel_bank] = channel_set;
            arrival[channel_set] = new[TONES];
            set_beats[channel_set] = new[TONES];
            port_accept[channel_set] = new[TONES];
            for (int t = 0; t < TONES; t++) arrival[channel_set][t] = -1;
          end
          if (in_frame) begin
            forwarded.push_back('{set_id: channel_set, tone: channel_tone, beat: head.data, accepted: cycle});
            set_beats[channel_set][channel_tone]   = head.data;
            port_accept[channel_set][channel_tone] = head.port_cycle;
            if (length_error) begin
              cut_accept[channel_set] = head.port_cycle;
              if (model_owner[channel_bank] == channel_set) begin
                model_live[channel_bank]  = 1'b0;
                model_owner[channel_bank] = -1;
              end
              channel_in_set = 1'b0;
            end else if (channel_tone == TONES - 1) begin
              expect_set_done = 1'b1;
              channel_in_set  = 1'b0;
            end else begin
              channel_in_set = 1'b1;
            end
            channel_tone++;
          end
        end
      end
      if (channel_accept) begin
        model_slice.push_back('{data: ch_tdata, first: ch_tuser[0], last: ch_tlast, port_cycle: cycle, seen: 1'b0
                              });
      end
      model_slice_count = model_slice.size();
      if (model_slice_count == 2 && u_dut.hold) full_slice_holds++;

      // readiness for the next cycle: exact for a refused beat, good for any beat otherwise
      refused = data_tvalid && !data_accept;
      if (data_tone % 2 == 1) begin
        continue_sure  = 1'b1;
        continue_maybe = 1'b1;
      end else begin
        pair_window(model_active, data_tone / 2, continue_sure, continue_maybe);
      end
      pair_window(model_active, 0, active_sure, active_maybe);
      pair_window(!model_active, 0, other_sure, other_maybe);
      if (refused && !data_tuser[DU_START]) begin
        pair_ready_must = !data_in_symbol || continue_sure;
        pair_ready_may  = !data_in_symbol || continue_maybe;
      end else if (refused && data_tuser[DU_MARK] && model_live[!model_active]) begin
        pair_ready_must = other_sure;
        pair_ready_may  = other_maybe;
      end else if (refused) begin
        pair_ready_must = active_sure;
        pair_ready_may  = active_maybe;
      end else if (data_in_symbol) begin
        pair_ready_must = continue_sure;
        pair_ready_may  = continue_maybe;
      end else begin
        pair_ready_must = active_sure && other_sure;
        pair_ready_may  = active_maybe && other_maybe;
      end
      refused_before = refused;
      pair_ready_before = pair_ready;

      // events
      if (symbol_start !== expect_start) fail("symbol start event");
      else pass();
      if (ppdu_start_accept !== expect_ppdu) fail("ppdu start event");
      else pass();
      if (swap !== (data_accept && do_swap)) fail("bank swap");
      else pass();
      if (missing_channel !== expect_missing) fail("missing channel event");
      else pass();
      if (data_framing_error !== expect_data_error) fail("data framing error event");
      else pass();
      if (channel_framing_error !== expect_channel_error) fail("channel framing error event");
      else pass();
      if (set_done !== expect_set_done) fail("set done event");
      else pass();
      if (claim !== expect_claim) fail("claim");
      else pass();
      if (backlog && cycle - recent_data_error > 64) fail("write backlog without a data framing error");

      // boundary
      if (!freeze) begin
        if (expected.size() > 0 && expected[0].accepted + longint'(INGRESS_DEPTH) <= cycle) begin
          entry = expected.pop_front();
          tones_checked++;
          if (!job_valid) begin
            fail($sformatf("tone %0d accepted in cycle %0d missing at the boundary", entry.tag.tone, entry.accepted));
          end else if (job.record !== entry.job.record) begin
            fail($sformatf(
                 "tone %0d symbol %0d record mismatch (set %0d and tone %0d in the record)",
                 entry.tag.tone,
                 entry.tag.symbol,
                 job.record[15:0],
                 job.record[27:16]
                 ));
          end else if (job !== entry.job || tag !== entry.tag) begin
            fail($sformatf(
                 "tone %0d symbol %0d fields: job %h tag %h, expected job %h tag %h",
                 entry.tag.tone,
                 entry.tag.symbol,
                 job[REC_W+:160],
                 tag,
                 entry.job[REC_W+:160],
                 entry.tag
                 ));
          end else pass();
        end else if (job_valid) begin
          fail($sformatf("unexpected tone %0d at the boundary", tag.tone));
        end
      end

      // register block: commit, table read port, host writes
      if (apply) begin
        ru_active <= !ru_active;
        ru_valid[!ru_active] <= 1'b1;
        ru_copy_valid <= 1'b1;
        gain <= gain_shadow;
        clip <= clip_shadow;
        commit_pending <= 1'b0;
        last_apply = cycle;
        // a commit write completing in the apply cycle, the shadow is then the table just replaced
        if (chained_commits > 0) begin
          chained_commits--;
          commit_pending <= 1'b1;
          commit_cycle   <= cycle;
        end
      end
      ru_read_data <= ru_read_enable ? ru_table[ru_active][ru_read_address] : ru_entry_t'({$urandom, $urandom});
      if (!commit_pending && !apply && cycle > last_apply + 8 &&
          (commit_served != commit_requests || commit_enable && draw(
              host_rng, 1000
          ) < 3)) begin
        commit_served <= commit_requests;
        for (int index = 0; index < RU_ENTRIES; index++) begin
          ru_table[!ru_active][index] <= random_entry(index);
        end
        gain_shadow <= GAIN_W'(draw(host_rng, 65536));
        clip_shadow <= CLIP_W'(draw(host_rng, 128));
        commit_pending <= 1'b1;
        commit_cycle <= cycle;
      end

      // qr stand-in
      slot = qr_line[qr_pointer];
      qr_line[qr_pointer] = '{valid: sqr_in_valid, tag: sqr_in_tag, h: sqr_in_h, nv: sqr_in_nv};
      qr_pointer = (qr_pointer + 1) % QR_DELAY;
      sqr_out_valid <= slot.valid;
      sqr_out_tag <= slot.tag;
      sqr_out_record <= qr_record({slot.nv, slot.h});
      if (forwarded.size() > 0 && forwarded[0].accepted + 1 + longint'(QR_DELAY) == cycle) begin
        if (!slot.valid) begin
          fail($sformatf("channel beat of cycle %0d did not reach the qr", forwarded[0].accepted));
        end else if ({slot.nv, slot.h} !== forwarded[0].beat) begin
          fail($sformatf("channel beat of cycle %0d changed on its way to the qr", forwarded[0].accepted));
        end else begin
          pass();
          arrival[forwarded[0].set_id][forwarded[0].tone] = int'(cycle) + 1;
        end
        void'(forwarded.pop_front());
      end else if (slot.valid) begin
        fail("qr input without an accepted channel beat");
      end
    end
  end

  // scenario helpers
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained();
    while (set_queue.size() > 0 || symbol_queue.size() > 0 || channel_busy || data_busy || ch_tvalid || data_tvalid)
      @(posedge clk);
    wait_cycles(QR_DELAY + 20);
  endtask

  function automatic set_command_t full_set(input longint not_before, input int gap);
    set_command_t command;
    command.set_id = next_set_id;
    next_set_id = next_set_id % 60000 + 1;
    command.first = 1'b1;
    command.length = TONES;
    command.tlast_at = TONES - 1;
    command.not_before = not_before;
    command.gap_percent = gap;
    return command;
  endfunction

  function automatic symbol_command_t symbol(input bit mark, input bit ppdu, input longint not_before);
    symbol_command_t command;
    command.start = 1'b1;
    command.mark = mark;
    command.ppdu = ppdu;
    command.length = TONES;
    command.tlast_at = TONES - 1;
    command.not_before = not_before;
    command.gap_percent = 0;
    command.skip_percent = 10;
    command.stall_offset = -1;
    return command;
  endfunction

  task automatic commit_now();
    commit_requests++;
    while (commit_served != commit_requests) @(posedge clk);
  endtask

  // a set in the non-active bank, complete before the next step
  task automatic ready_set();
    set_queue.push_back(full_set(0, 0));
    wait_drained();
  endtask

  task automatic reset_pulse(input int length);
    rst_n <= 1'b0;
    wait_cycles(length);
    rst_n <= 1'b1;
  endtask

  // directed cases
  task automatic case_basic();
    ready_set();
    commit_now();
    symbol_queue.push_back(symbol(1, 1, 0));
    symbol_queue.push_back(symbol(0, 0, 0));
    wait_drained();
  endtask

  task automatic case_claim_near_mark(input int offset);
    longint at;
    ready_set();
    at = cycle + 10;
    set_queue.push_back(full_set(at, 0));
    symbol_queue.push_back(symbol(1, 0, at + longint'(offset)));
    symbol_queue.push_back(symbol(0, 0, 0));
    wait_drained();
  endtask

  task automatic case_set_with_mark(input int gap);
    longint at;
    at = cycle + 10;
    set_queue.push_back(full_set(at, gap));
    symbol_queue.push_back(symbol(1, 0, at + 2));
    wait_drained();
    if (gap == 0) begin
      if (last_swap_wait > WAIT_LIMIT) fail($sformatf("stall after a swap %0d cycles", last_swap_wait));
      else pass();
      $display("%s: stall after a swap to a set in progress %0d cycles (qr delay %0d)", NAME, last_swap_wait, QR_DELAY);
    end
  endtask

  task automatic case_discard_while_read(input int cut);
    set_command_t command;
    longint at;
    at = cycle + 10;
    command = full_set(at, 0);
    command.length = cut;
    command.tlast_at = cut - 1;
    set_queue.push_back(command);
    symbol_queue.push_back(symbol(1, 0, at + 2));
    wait_drained();
  endtask

  task automatic case_freeze_sweep(input int offsets);
    symbol_command_t command;
    for (int offset = 0; offset < offsets; offset++) begin
      ready_set();
      command = symbol(0, 0, 0);
      command.stall_offset = offset;
      command.skip_percent = 0;
      symbol_queue.push_back(command);
      command = symbol(1, 0, 0);
      command.skip_percent = 0;
      command.stall_offset = offset / 2;
      symbol_queue.push_back(command);
      wait_drained();
    end
  endtask

  task automatic case_reset_in_traffic();
    set_queue.push_back(full_set(0, 10));
    symbol_queue.push_back(symbol(1, 0, 0));
    wait_cycles(TONES / 2 + 7);
    reset_pulse(3);
    wait_drained();
  endtask

  // sets shorter than the qr depth at full rate while a marked start waits, each cut by the next first beat or by
  // an early TLAST, then a complete set
  task automatic case_short_sets(input int length, input bit early_last);
    set_command_t command;
    longint at;
    at = cycle + 10;
    for (int set = 0; set < 6; set++) begin
      command = full_set(set == 0 ? at : 0, 0);
      command.length = length;
      command.tlast_at = early_last ? length - 1 : -1;
      set_queue.push_back(command);
    end
    set_queue.push_back(full_set(0, 0));
    symbol_queue.push_back(symbol(1, 0, at + 2));
    symbol_queue.push_back(symbol(1, 0, 0));
    wait_drained();
  endtask

  // a set cut short by the next first beat while a symbol trails it
  task automatic case_cut_by_first(input int cut);
    set_command_t command;
    longint at;
    at = cycle + 10;
    command = full_set(at, 0);
    command.length = cut;
    command.tlast_at = -1;
    set_queue.push_back(command);
    set_queue.push_back(full_set(0, 0));
    symbol_queue.push_back(symbol(1, 0, at + 2));
    symbol_queue.push_back(symbol(1, 0, 0));
    wait_drained();
  endtask

  // a marked start inside a symbol swaps to a set claimed a few cycles before, whose pair 0 is not written
  task automatic case_mark_inside_symbol(input int lead);
    symbol_command_t command;
    longint at;
    ready_set();
    at = cycle + 10;
    command = symbol(1, 0, at);
    command.length = TONES / 2;
    command.tlast_at = -1;
    command.skip_percent = 0;
    symbol_queue.push_back(command);
    set_queue.push_back(full_set(at + longint'(TONES / 2 - lead), 0));
    symbol_queue.push_back(symbol(1, 0, 0));
    wait_drained();
  endtask

  // reset while a marked start waits for its pair, with beats on both ports in the first cycle after it
  task automatic case_reset_in_wait();
    longint at;
    at = cycle + 10;
    set_queue.push_back(full_set(at, 0));
    symbol_queue.push_back(symbol(1, 0, at + 2));
    wait_cycles(20);
    reset_pulse(2);
    @(posedge clk);
    if (data_tvalid && data_tready && ch_tvalid && ch_tready) pass();
    else fail("beats of both ports not taken in the first cycle after reset");
    wait_drained();
  endtask

  // a set claims its bank while pairs of the set before it are still buffered
  task automatic case_claim_behind_set(input int gap);
    longint at;
    at = cycle + 10;
    set_queue.push_back(full_set(at, 0));
    set_queue.push_back(full_set(at + longint'(TONES + gap), 0));
    symbol_queue.push_back(symbol(1, 0, at + longint'(TONES + gap + 3)));
    wait_drained();
  endtask

  // one-beat ppdu-start symbols on a table whose entry 1 starts at tone 0
  task automatic case_ppdu_bursts_degenerate();
    symbol_command_t command;
    degenerate_tables = 1'b1;
    commit_now();
    for (int burst = 0; burst < 4; burst++) begin
      command = symbol(1, 1, 0);
      command.length = 1;
      command.tlast_at = -1;
      symbol_queue.push_back(command);
    end
    symbol_queue.push_back(symbol(0, 0, 0));
    wait_drained();
    degenerate_tables = 1'b0;
  endtask

  // start beats every cycle while the active bank is still written
  task automatic case_read_storm();
    symbol_command_t command;
    longint at;
    at = cycle + 10;
    set_queue.push_back(full_set(at, 0));
    command = symbol(1, 0, at + 2);
    command.length = 3;
    command.tlast_at = -1;
    symbol_queue.push_back(command);
    for (int beat = 0; beat < 3 * TONES; beat++) begin
      command = symbol(0, 0, 0);
      command.length = 1 + beat % 3;
      command.tlast_at = -1;
      symbol_queue.push_back(command);
    end
    wait_drained();
  endtask

  typedef enum int {
    TABLE_RANDOM,
    TABLE_ENTRY1_AT_0,
    TABLE_STAIRCASE,
    TABLE_LOW
  } table_kind_e;

  task automatic set_tables(input table_kind_e kind);
    degenerate_tables = kind == TABLE_ENTRY1_AT_0;
    staircase_tables = kind == TABLE_STAIRCASE;
    low_tables = kind == TABLE_LOW;
  endtask

  // ppdu starts 1 to 4 beats apart, each applying a commit, on tables whose first entries start at tones 0 to 3,
  // spacing 0 mixes the spacings
  task automatic case_commit_chain(input int spacing, input table_kind_e kind);
    symbol_command_t command;
    int mixed[7] = '{1, 3, 1, 2, 4, 1, 2};
    set_tables(kind);
    commit_now();
    command = symbol(1, 1, 0);
    command.length = 1;
    command.tlast_at = -1;
    symbol_queue.push_back(command);
    wait_drained();
    commit_now();
    chained_commits = 5;
    for (int burst = 0; burst < 7; burst++) begin
      command = symbol(1, 1, 0);
      command.length = spacing > 0 ? spacing : mixed[burst];
      command.tlast_at = -1;
      symbol_queue.push_back(command);
    end
    symbol_queue.push_back(symbol(0, 0, 0));
    wait_drained();
    chained_commits = 0;
    set_tables(TABLE_RANDOM);
  endtask

  // ppdu starts and plain starts 1 to 4 beats apart without commits
  task automatic case_start_spacing(input table_kind_e kind);
    symbol_command_t command;
    set_tables(kind);
    commit_now();
    for (int burst = 0; burst < 12; burst++) begin
      command = symbol(1, burst % 3 != 1, 0);
      command.length = 1 + burst % 4;
      command.tlast_at = -1;
      symbol_queue.push_back(command);
    end
    symbol_queue.push_back(symbol(0, 0, 0));
    wait_drained();
    set_tables(TABLE_RANDOM);
  endtask

  task automatic case_ppdu_bursts();
    symbol_command_t command;
    ready_set();
    commit_now();
    for (int burst = 0; burst < 6; burst++) begin
      command = symbol(1, 1, 0);
      command.length = 1 + burst % 3;
      command.tlast_at = -1;
      symbol_queue.push_back(command);
    end
    symbol_queue.push_back(symbol(0, 0, 0));
    wait_drained();
  endtask

  initial begin
    // fixed seeds, an offset from the command line explores others
    if (!$value$plusargs("seed_offset=%d", seed_offset)) seed_offset = 0;
    channel_rng = (SEED + seed_offset) * 3 + 1;
    data_rng = (SEED + seed_offset) * 5 + 2;
    stall_rng = (SEED + seed_offset) * 7 + 3;
    host_rng = (SEED + seed_offset) * 11 + 4;
    passed = 0;
    failed = 0;
    done = 1'b0;
    next_set_id = 1;
    random_channel = 1'b0;
    random_data = 1'b0;
    random_errors = 1'b0;
    stall_percent = 0;
    channel_gap_percent = 0;
    data_gap_percent = 0;
    commit_enable = 1'b0;
    degenerate_tables = 1'b0;
    staircase_tables = 1'b0;
    chained_commits = 0;
    low_tables = 1'b0;
    tight_walks = 0;
    tight_commits = 0;
    storm = 1'b0;
    channel_busy = 1'b0;
    data_busy = 1'b0;
    ch_tvalid = 1'b0;
    data_tvalid = 1'b0;
    qr_pointer = 0;
    last_apply = 0;
    recent_data_error = -1000;
    model_sets = 0;
    commit_requests = 0;
    commit_served = 0;
    max_swap_wait = 0;
    max_data_wait = 0;
    start_window_tones = 0;
    claims_held = 0;
    swap_holds = 0;
    one_beat_held = 0;
    one_beat_sets = 0;
    walk_end_tones = 0;
    starts_unwritten = 0;
    full_slice_holds = 0;
    for (int copy = 0; copy < 2; copy++) begin
      for (int index = 0; index < RU_ENTRIES; index++) begin
        ru_table[copy][index] = random_entry(index);
      end
    end
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;

    // the record pair fits the macro tiling
    if (STORE_WORD_W <= STORE_MACROS_PER_BANK * MACRO_WIDTH) pass();
    else fail("record pair wider than the macro tiling");

    // record width and macros a bank as the specification gives them for four and eight chains
    if (N_RX == 4 || N_RX == 8) begin
      if (REC_W == (N_RX == 8 ? 1336 : 808) && STORE_MACROS_PER_BANK == (N_RX == 8 ? 69 : 42)) pass();
      else fail($sformatf("%0d chains: record of %0d bits in %0d macros a bank", N_RX, REC_W, STORE_MACROS_PER_BANK));
    end

    // tones before any channel set
    symbol_queue.push_back(symbol(1, 0, 0));
    wait_drained();

    case_basic();
    case_set_with_mark(0);
    if (TONES <= 256) begin
      for (int offset = -3; offset <= 5; offset++) begin
        case_claim_near_mark(offset);
      end
    end else begin
      case_claim_near_mark(0);
      case_claim_near_mark(3);
    end
    case_discard_while_read(TONES / 4);
    case_discard_while_read(TONES - 1);
    if (TONES <= 256) begin
      case_set_with_mark(30);
    end
    case_freeze_sweep(TONES <= 256 ? 9 : 3);
    case_ppdu_bursts();
    case_ppdu_bursts_degenerate();
    for (int spacing = 0; spacing <= 4; spacing++) begin
      case_commit_chain(spacing, TABLE_ENTRY1_AT_0);
      case_commit_chain(spacing, TABLE_STAIRCASE);
      case_commit_chain(spacing, TABLE_LOW);
    end
    case_start_spacing(TABLE_STAIRCASE);
    case_start_spacing(TABLE_LOW);
    case_start_spacing(TABLE_ENTRY1_AT_0);
    if (TONES > RU_ENTRIES) begin
      staircase_tables = 1'b1;
      case_basic();
      staircase_tables = 1'b0;
    end
    for (int gap = 0; gap < 4; gap++) begin
      case_claim_behind_set(gap);
    end
    case_read_storm();
    foreach (short_lengths[index]) begin
      case_short_sets(short_lengths[index], 1'b0);
      case_short_sets(short_lengths[index], 1'b1);
    end
    case_cut_by_first(TONES / 4);
    case_cut_by_first(3);
    for (int lead = 0; lead < 6; lead++) begin
      case_mark_inside_symbol(lead);
    end
    case_reset_in_wait();
    degenerate_tables = 1'b1;
    case_basic();
    degenerate_tables = 1'b0;
    case_reset_in_traffic();

    // random soak
    random_channel = 1'b1;
    random_data = 1'b1;
    random_errors = 1'b1;
    commit_enable = 1'b1;
    channel_gap_percent = 20;
    data_gap_percent = 20;
    stall_percent = 3;
    for (int part = 0; part < 5; part++) begin
      wait_cycles(SOAK_CYCLES / 5);
      if (part == 1) reset_pulse(2);
      stall_percent = part == 2 ? 20 : 3;
      storm = part == 3;
    end
    random_channel = 1'b0;
    random_data = 1'b0;
    storm = 1'b0;

    // a complete set releases a tone that waits on a set left open
    while (channel_busy) @(posedge clk);
    set_queue.push_back(full_set(0, 0));
    wait_drained();

    $display("%s: %0d tones checked, %0d without channel, %0d swaps, longest wait for a swap %0d, backlog cycles %0d",
             NAME, tones_checked, no_channel_tones, swaps_seen, max_swap_wait, backlog_cycles);
    $display("%s: %0d tones moved on every beat of a symbol cut by the next start, %0d of them before a commit", NAME,
             tight_walks, tight_commits);
    $display(
        "%s: longest data wait %0d cycles against a bound of %0d (qr depth %0d), %0d claims held, %0d holds with a full slice",
        NAME, max_data_wait, WAIT_BOUND, QR_DEPTH, claims_held, full_slice_holds);
    $display("%s: %0d starts inside a symbol found pair 0 of their set unwritten", NAME, starts_unwritten);
    $display("%s: %0d tones at entry %0d of the walk", NAME, walk_end_tones, RU_ENTRIES - 1);
    if (TONES <= RU_ENTRIES || walk_end_tones > 0) pass();
    else fail("the walk never reached its last entry");
    $display("%s: %0d claims held by a swap, %0d one-beat sets, %0d of them held", NAME, swap_holds, one_beat_sets,
             one_beat_held);
    if (claims_held > 0 && full_slice_holds > 0 && starts_unwritten > 0 && swap_holds > 0 && one_beat_sets > 0) pass();
    else fail("no claim was held, no hold met a full slice, or no start met an unwritten pair 0");
    if (tight_commits > 0) pass();
    else fail("no tone moved on every beat of a symbol cut by a start that applies a commit");
    done = 1'b1;
  end

endmodule
