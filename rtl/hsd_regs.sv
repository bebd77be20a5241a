module hsd_regs
  import hsd_pkg::*;
#(
    parameter int COUNT_W = APB_DATA_W,
    parameter int BANK_STATE_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    // the two low address bits select a byte and are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    // protection attributes are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    output logic                    o_irq,

    // active configuration
    output logic [    GAIN_W-1:0] o_gain,
    output logic [    CLIP_W-1:0] o_clip,
    output logic [DEADLINE_W-1:0] o_deadline,
    output logic [  GAIN_A_W-1:0] o_ap_gain,
    output logic                  o_ap_enable,

    // a ppdu start accepted while this is set applies the shadow values, the a priori enable included
    output logic o_commit_pending,
    output logic o_ap_enable_shadow,

    // the same after this cycle's write and commit, for the ingress's registered readiness
    output logic o_commit_pending_next,
    output logic o_ap_enable_next,
    output logic o_ap_enable_shadow_next,

    // a priori wait limit, and the port's flush
    output logic [AP_WAIT_W-1:0] o_ap_wait,
    output logic [AP_WAIT_W-1:0] o_ap_wait_shadow,
    output logic                 o_ap_arm,
    input  logic                 i_ap_flushing,

    // ru walk, active copy
    input  logic                     i_ru_read_enable,
    input  logic      [RU_IDX_W-1:0] i_ru_read_address,
    output ru_entry_t                o_ru_read_data,
    output ru_entry_t [         1:0] o_ru_head,
    output logic                     o_ru_copy_valid,

    // channel store status
    input logic [1:0][BANK_STATE_W-1:0] i_bank_state,
    input logic                         i_active_bank,

    // input-side events
    input logic i_ppdu_start_accept,
    input logic i_symbol_start,
    input logic i_channel_set_done,
    input logic i_swap,
    input logic i_framing_error_data,
    input logic i_framing_error_channel,
    input logic i_missing_channel,
    input logic i_ap_framing_error,
    input logic i_ap_time_out,

    // output-side events
    input logic i_ppdu_tone_out,
    input logic i_tone_out,
    input logic i_deadline_miss,
    input logic i_timer_overflow,
    input logic i_saturation,
    input logic i_clip
);

  // register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_LATENCY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_GAIN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLIP = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEADLINE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_APRIORI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_LAST_COUNT = 12'h140;
  localparam int WORD_LSB = 2;
  localparam int COUNT_INDEX_W = 4;
  localparam int COUNT_BLOCK_LSB = WORD_LSB + COUNT_INDEX_W;
  localparam int RU_WINDOW_BIT = APB_ADDR_W - 1;
  localparam int RU_HIGH_BIT = WORD_LSB;
  localparam int RU_ENTRY_LSB = RU_HIGH_BIT + 1;
  localparam int STRB_W = APB_DATA_W / 8;

  // register contents
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4853_4401;
  localparam logic [GAIN_W-1:0] GAIN_RESET = 16'h0400;
  localparam logic [CLIP_W-1:0] CLIP_RESET = 7'h7F;
  localparam logic [DEADLINE_W-1:0] DEADLINE_RESET = '0;
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_AP_ARM = 1;
  localparam int STATUS_BANK0 = 0;
  localparam int STATUS_BANK1 = 4;
  localparam int STATUS_ACTIVE_BANK = 8;
  localparam int STATUS_RU_COPY = 9;
  localparam int STATUS_PENDING = 10;
  localparam int STATUS_FLUSHING = 11;
  localparam int LATENCY_VALUE_W = 16;
  localparam int LATENCY_CHAINS = 16;
  localparam int APRIORI_ENABLE = 0;
  localparam int APRIORI_WAIT = 8;
  localparam int APRIORI_GAIN = 16;

  // interrupt flags
  localparam int IRQ_FRAMING = 0;
  localparam int IRQ_MISSING = 1;
  localparam int IRQ_DEADLINE = 2;
  localparam int IRQ_OVERFLOW = 3;
  localparam int IRQ_SATURATION = 4;
  localparam int IRQ_APRIORI = 5;
  localparam int IRQ_AP_TIME_OUT = 6;
  localparam int IRQ_W = 7;

  // counters
  localparam int COUNT_SYMBOLS = 0;
  localparam int COUNT_TONES = 1;
  localparam int COUNT_SETS = 2;
  localparam int COUNT_SWAPS = 3;
  localparam int COUNT_FRAMING = 4;
  localparam int COUNT_MISSING = 5;
  localparam int COUNT_DEADLINE = 6;
  localparam int COUNT_SATURATION = 7;
  localparam int COUNT_CLIPS = 8;
  localparam int COUNT_APRIORI = 9;
  localparam int COUNTERS = 10;
  localparam int STEP_MAX = 2;
  localparam int STEP_W = $clog2(STEP_MAX + 1);
  localparam logic [COUNTERS-1:0] OUTPUT_SIDE =
      (1 << COUNT_TONES) | (1 << COUNT_DEADLINE) | (1 << COUNT_SATURATION) | (1 << COUNT_CLIPS);

  function automatic logic [APB_DATA_W-1:0] byte_merge(
      input logic [APB_DATA_W-1:0] old_value, input logic [APB_DATA_W-1:0] new_value, input logic [STRB_W-1:0] strobe);
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (strobe[lane]) old_value[lane*8+:8] = new_value[lane*8+:8];
    end
    return old_value;
  endfunction

  // apb decode
  logic                                  apb_setup;
  logic                                  apb_access;
  logic                                  sel_id;
  logic                                  sel_ctrl;
  logic                                  sel_status;
  logic                                  sel_irq_status;
  logic                                  sel_irq_enable;
  logic                                  sel_latency;
  logic                                  sel_gain;
  logic                                  sel_clip;
  logic                                  sel_deadline;
  logic                                  sel_apriori;
  logic                                  sel_count;
  logic                                  sel_last_count;
  logic                                  sel_ru;
  logic [COUNT_INDEX_W-1:0]              count_index;
  logic                                  mapped;
  logic                                  ru_read;
  logic                                  ru_wait_nxt;
  logic                                  ru_wait_r;
  logic                                  ru_read_start;
  logic                                  ru_read_capture;
  logic                                  transfer_done;
  logic                                  refused;
  logic                                  write_done;
  logic [   APB_DATA_W-1:0]              read_data;
  logic [   APB_DATA_W-1:0]              prdata_nxt;
  logic [   APB_DATA_W-1:0]              prdata_r;
  logic [ RU_ENTRY_W/2-1:0]              ru_host_read_data;

  // state
  logic                                  pending_nxt;
  logic                                  pending_r;
  logic                                  commit_request;
  logic                                  commit_apply;
  logic                                  active_copy_nxt;
  logic                                  active_copy_r;
  logic                                  copy_valid_nxt;
  logic                                  copy_valid_r;
  logic [       GAIN_W-1:0]              shadow_gain_nxt;
  logic [       GAIN_W-1:0]              shadow_gain_r;
  logic [       CLIP_W-1:0]              shadow_clip_nxt;
  logic [       CLIP_W-1:0]              shadow_clip_r;
  logic [   DEADLINE_W-1:0]              shadow_deadline_nxt;
  logic [   DEADLINE_W-1:0]              shadow_deadline_r;
  logic [       GAIN_W-1:0]              gain_nxt;
  logic [       GAIN_W-1:0]              gain_r;
  logic [       CLIP_W-1:0]              clip_nxt;
  logic [       CLIP_W-1:0]              clip_r;
  logic [   DEADLINE_W-1:0]              deadline_nxt;
  logic [   DEADLINE_W-1:0]              deadline_r;
  logic                                  shadow_ap_enable_nxt;
  logic                                  shadow_ap_enable_r;
  logic [     GAIN_A_W-1:0]              shadow_ap_gain_nxt;
  logic [     GAIN_A_W-1:0]              shadow_ap_gain_r;
  logic                                  ap_enable_nxt;
  logic                                  ap_enable_r;
  logic [     GAIN_A_W-1:0]              ap_gain_nxt;
  logic [     GAIN_A_W-1:0]              ap_gain_r;
  logic [    AP_WAIT_W-1:0]              shadow_ap_wait_nxt;
  logic [    AP_WAIT_W-1:0]              shadow_ap_wait_r;
  logic [    AP_WAIT_W-1:0]              ap_wait_nxt;
  logic [    AP_WAIT_W-1:0]              ap_wait_r;
  logic [   APB_DATA_W-1:0]              apriori_word;
  logic [   APB_DATA_W-1:0]              apriori_merged;
  logic [        IRQ_W-1:0]              irq_event;
  logic [        IRQ_W-1:0]              irq_clear;
  logic [        IRQ_W-1:0]              irq_status_nxt;
  logic [        IRQ_W-1:0]              irq_status_r;
  logic [        IRQ_W-1:0]              irq_enable_nxt;
  logic [        IRQ_W-1:0]              irq_enable_r;
  logic [     COUNTERS-1:0]              counter_restart;
  logic [     COUNTERS-1:0][ STEP_W-1:0] counter_step;
  logic [     COUNTERS-1:0][COUNT_W-1:0] count;
  logic [     COUNTERS-1:0][COUNT_W-1:0] last_count;
  logic [   APB_DATA_W-1:0]              merged;

  assign apb_setup = i_psel && !i_penable;
  assign apb_access = i_psel && i_penable;

  assign sel_id = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_ID[APB_ADDR_W-1:WORD_LSB];
  assign sel_ctrl = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_CTRL[APB_ADDR_W-1:WORD_LSB];
  assign sel_status = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_STATUS[APB_ADDR_W-1:WORD_LSB];
  assign sel_irq_status = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_IRQ_STATUS[APB_ADDR_W-1:WORD_LSB];
  assign sel_irq_enable = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_IRQ_ENABLE[APB_ADDR_W-1:WORD_LSB];
  assign sel_latency = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_LATENCY[APB_ADDR_W-1:WORD_LSB];
  assign sel_gain = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_GAIN[APB_ADDR_W-1:WORD_LSB];
  assign sel_clip = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_CLIP[APB_ADDR_W-1:WORD_LSB];
  assign sel_deadline = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_DEADLINE[APB_ADDR_W-1:WORD_LSB];
  assign sel_apriori = i_paddr[APB_ADDR_W-1:WORD_LSB] == ADDR_APRIORI[APB_ADDR_W-1:WORD_LSB];
  assign count_index = i_paddr[WORD_LSB+:COUNT_INDEX_W];
  assign sel_count = (i_paddr[APB_ADDR_W-1:COUNT_BLOCK_LSB] == ADDR_COUNT[APB_ADDR_W-1:COUNT_BLOCK_LSB]) &&
      (count_index < COUNT_INDEX_W'(COUNTERS));
  assign sel_last_count =
      (i_paddr[APB_ADDR_W-1:COUNT_BLOCK_LSB] == ADDR_LAST_COUNT[APB_ADDR_W-1:COUNT_BLOCK_LSB]) &&
      (count_index < COUNT_INDEX_W'(COUNTERS));
  assign sel_ru = i_paddr[RU_WINDOW_BIT];

  assign mapped = sel_id || sel_ctrl || sel_status || sel_irq_status || sel_irq_enable || sel_latency ||
      sel_gain || sel_clip || sel_deadline || sel_apriori || sel_count || sel_last_count || sel_ru;

  // ru window reads wait one cycle for the macro
  assign ru_read = sel_ru && !i_pwrite;
  assign ru_read_start = apb_setup && ru_read;
  assign ru_read_capture = apb_access && ru_read && !ru_wait_r;
  assign ru_wait_nxt = ru_read_capture;
  assign o_pready = i_rst_n && !ru_read_capture;

  // shadowed writes and a new commit are refused while a commit is pending
  assign transfer_done = apb_access && o_pready;
  assign refused = !mapped ||
      (i_pwrite && pending_r &&
       (sel_ru || sel_gain || sel_clip || sel_deadline || sel_apriori || (sel_ctrl && merged[CTRL_COMMIT]))) ||
      (i_pwrite && sel_ru && (i_pstrb != '1));
  assign o_pslverr = transfer_done && refused;
  assign write_done = transfer_done && i_pwrite && !refused;

  // read data is taken in the setup phase, ru data one cycle into the access phase
  always_comb begin
    read_data = '0;
    if (sel_id) read_data = ID_VALUE;
    if (sel_ctrl) read_data[CTRL_COMMIT] = pending_r;
    if (sel_status) begin
      read_data[STATUS_BANK0+:BANK_STATE_W] = i_bank_state[0];
      read_data[STATUS_BANK1+:BANK_STATE_W] = i_bank_state[1];
      read_data[STATUS_ACTIVE_BANK] = i_active_bank;
      read_data[STATUS_RU_COPY] = active_copy_r;
      read_data[STATUS_PENDING] = pending_r;
      read_data[STATUS_FLUSHING] = i_ap_flushing;
    end
    if (sel_irq_status) read_data[IRQ_W-1:0] = irq_status_r;
    if (sel_irq_enable) read_data[IRQ_W-1:0] = irq_enable_r;
    if (sel_latency) begin
      read_data[LATENCY_VALUE_W-1:0] = LATENCY_VALUE_W'(LATENCY);
      read_data[LATENCY_CHAINS+:CHAINS_W] = CHAINS_CODE;
    end
    if (sel_gain) read_data[GAIN_W-1:0] = shadow_gain_r;
    if (sel_clip) read_data[CLIP_W-1:0] = shadow_clip_r;
    if (sel_deadline) read_data[DEADLINE_W-1:0] = shadow_deadline_r;
    if (sel_apriori) read_data = apriori_word;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (count_index == COUNT_INDEX_W'(counter)) begin
        if (sel_count) read_data[COUNT_W-1:0] = count[counter];
        if (sel_last_count) read_data[COUNT_W-1:0] = last_count[counter];
      end
    end
    if (i_pwrite) read_data = '0;
  end

  always_comb begin
    prdata_nxt = prdata_r;
    if (apb_setup) prdata_nxt = read_data;
    else if (ru_read_capture) prdata_nxt = ru_host_read_data;
  end

  // loaded in reset too, so an access phase right after reset returns reset values
  always_ff @(posedge i_clk) begin
    prdata_r <= prdata_nxt;
  end

  assign o_prdata = prdata_r;

  // register writes
  assign merged = byte_merge('0, i_pwdata, i_pstrb);
  assign commit_request = write_done && sel_ctrl && merged[CTRL_COMMIT];
  assign commit_apply = pending_r && i_ppdu_start_accept;

  // apriori as a bus word, for reads and for merging strobed writes
  always_comb begin
    apriori_word = '0;
    apriori_word[APRIORI_ENABLE] = shadow_ap_enable_r;
    apriori_word[APRIORI_WAIT+:AP_WAIT_W] = shadow_ap_wait_r;
    apriori_word[APRIORI_GAIN+:GAIN_A_W] = shadow_ap_gain_r;
  end

  assign apriori_merged = byte_merge(apriori_word, i_pwdata, i_pstrb);

  always_comb begin
    shadow_gain_nxt = shadow_gain_r;
    shadow_clip_nxt = shadow_clip_r;
    shadow_deadline_nxt = shadow_deadline_r;
    irq_enable_nxt = irq_enable_r;
    irq_clear = '0;
    if (write_done && sel_gain) shadow_gain_nxt = GAIN_W'(byte_merge(APB_DATA_W'(shadow_gain_r), i_pwdata, i_pstrb));
    if (write_done && sel_clip) shadow_clip_nxt = CLIP_W'(byte_merge(APB_DATA_W'(shadow_clip_r), i_pwdata, i_pstrb));
    if (write_done && sel_deadline)
      shadow_deadline_nxt = DEADLINE_W'(byte_merge(APB_DATA_W'(shadow_deadline_r), i_pwdata, i_pstrb));
    if (write_done && sel_irq_enable) irq_enable_nxt = IRQ_W'(byte_merge(APB_DATA_W'(irq_enable_r), i_pwdata, i_pstrb));
    if (write_done && sel_irq_status) irq_clear = merged[IRQ_W-1:0];
  end

  always_comb begin
    shadow_ap_enable_nxt = shadow_ap_enable_r;
    shadow_ap_gain_nxt   = shadow_ap_gain_r;
    shadow_ap_wait_nxt   = shadow_ap_wait_r;
    if (write_done && sel_apriori) begin
      shadow_ap_enable_nxt = apriori_merged[APRIORI_ENABLE];
      shadow_ap_gain_nxt   = apriori_merged[APRIORI_GAIN+:GAIN_A_W];
      shadow_ap_wait_nxt   = apriori_merged[APRIORI_WAIT+:AP_WAIT_W];
    end
  end

  // commit, a request in the applying cycle is refused
  assign pending_nxt = commit_request || (pending_r && !commit_apply);
  assign active_copy_nxt = commit_apply ? !active_copy_r : active_copy_r;
  assign copy_valid_nxt = copy_valid_r || commit_apply;
  assign gain_nxt = commit_apply ? shadow_gain_r : gain_r;
  assign clip_nxt = commit_apply ? shadow_clip_r : clip_r;
  assign deadline_nxt = commit_apply ? shadow_deadline_r : deadline_r;
  assign ap_enable_nxt = commit_apply ? shadow_ap_enable_r : ap_enable_r;
  assign ap_gain_nxt = commit_apply ? shadow_ap_gain_r : ap_gain_r;
  assign ap_wait_nxt = commit_apply ? shadow_ap_wait_r : ap_wait_r;

  // a refused ctrl write arms nothing
  assign o_ap_arm = write_done && sel_ctrl && merged[CTRL_AP_ARM];

  // sticky flags, a new event wins over a clear
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FRAMING] = i_framing_error_data || i_framing_error_channel;
    irq_event[IRQ_MISSING] = i_missing_channel;
    irq_event[IRQ_DEADLINE] = i_deadline_miss;
    irq_event[IRQ_OVERFLOW] = i_timer_overflow;
    irq_event[IRQ_SATURATION] = i_saturation;
    irq_event[IRQ_APRIORI] = i_ap_framing_error;
    irq_event[IRQ_AP_TIME_OUT] = i_ap_time_out;
  end

  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ru_wait_r         <= 1'b0;
      pending_r         <= 1'b0;
      active_copy_r     <= 1'b0;
      copy_valid_r      <= 1'b0;
      shadow_gain_r     <= GAIN_RESET;
      shadow_clip_r     <= CLIP_RESET;
      shadow_deadline_r <= DEADLINE_RESET;
      gain_r            <= GAIN_RESET;
      clip_r            <= CLIP_RESET;
      deadline_r        <= DEADLINE_RESET;
      irq_status_r      <= '0;
      irq_enable_r      <= '0;
    end else begin
      ru_wait_r         <= ru_wait_nxt;
      pending_r         <= pending_nxt;
      active_copy_r     <= active_copy_nxt;
      copy_valid_r      <= copy_valid_nxt;
      shadow_gain_r     <= shadow_gain_nxt;
      shadow_clip_r     <= shadow_clip_nxt;
      shadow_deadline_r <= shadow_deadline_nxt;
      gain_r            <= gain_nxt;
      clip_r            <= clip_nxt;
      deadline_r        <= deadline_nxt;
      irq_status_r      <= irq_status_nxt;
      irq_enable_r      <= irq_enable_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_ap_enable_r <= 1'b0;
      shadow_ap_gain_r   <= '0;
      ap_enable_r        <= 1'b0;
      ap_gain_r          <= '0;
      shadow_ap_wait_r   <= '0;
      ap_wait_r          <= '0;
    end else begin
      shadow_ap_enable_r <= shadow_ap_enable_nxt;
      shadow_ap_gain_r   <= shadow_ap_gain_nxt;
      ap_enable_r        <= ap_enable_nxt;
      ap_gain_r          <= ap_gain_nxt;
      shadow_ap_wait_r   <= shadow_ap_wait_nxt;
      ap_wait_r          <= ap_wait_nxt;
    end
  end

  assign o_gain = gain_r;
  assign o_clip = clip_r;
  assign o_deadline = deadline_r;
  assign o_ap_enable = ap_enable_r;
  assign o_ap_gain = ap_gain_r;
  assign o_ap_enable_shadow = shadow_ap_enable_r;
  assign o_commit_pending = pending_r;
  assign o_commit_pending_next = pending_nxt;
  assign o_ap_enable_next = ap_enable_nxt;
  assign o_ap_enable_shadow_next = shadow_ap_enable_nxt;
  assign o_ap_wait = ap_wait_r;
  assign o_ap_wait_shadow = shadow_ap_wait_r;
  assign o_ru_copy_valid = copy_valid_r;
  assign o_irq = i_rst_n && |(irq_status_r & irq_enable_r);

  // counters, each side restarts on its own view of the ppdu start
  always_comb begin
    counter_step = '0;
    counter_step[COUNT_SYMBOLS] = STEP_W'(i_symbol_start);
    counter_step[COUNT_TONES] = STEP_W'(i_tone_out);
    counter_step[COUNT_SETS] = STEP_W'(i_channel_set_done);
    counter_step[COUNT_SWAPS] = STEP_W'(i_swap);
    counter_step[COUNT_FRAMING] = STEP_W'(i_framing_error_data) + STEP_W'(i_framing_error_channel);
    counter_step[COUNT_MISSING] = STEP_W'(i_missing_channel);
    counter_step[COUNT_DEADLINE] = STEP_W'(i_deadline_miss);
    counter_step[COUNT_SATURATION] = STEP_W'(i_saturation);
    counter_step[COUNT_CLIPS] = STEP_W'(i_clip);
    counter_step[COUNT_APRIORI] = STEP_W'(i_ap_framing_error);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_restart[counter] = OUTPUT_SIDE[counter] ? i_ppdu_tone_out : i_ppdu_start_accept;
    end
  end

  hsd_regs_counters #(
      .COUNTERS(COUNTERS),
      .COUNT_W (COUNT_W),
      .STEP_MAX(STEP_MAX)
  ) u_counters (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_step   (counter_step),
      .i_restart(counter_restart),
      .o_count  (count),
      .o_last   (last_count)
  );

  // ru table, two copies
  hsd_regs_ru #(
      .ENTRIES(RU_ENTRIES)
  ) u_ru (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_active_copy    (active_copy_r),
      .i_host_enable    (ru_read_start || (write_done && sel_ru)),
      .i_host_write     (write_done && sel_ru),
      .i_host_entry     (i_paddr[RU_ENTRY_LSB+:RU_IDX_W]),
      .i_host_high      (i_paddr[RU_HIGH_BIT]),
      .i_host_write_data(i_pwdata),
      .o_host_read_data (ru_host_read_data),
      .i_read_enable    (i_ru_read_enable),
      .i_read_address   (i_ru_read_address),
      .o_read_data      (o_ru_read_data),
      .o_head           (o_ru_head)
  );

`ifndef SYNTHESIS
  initial begin
    assert (COUNT_W <= APB_DATA_W)
    else $fatal(1, "counters wider than the bus");
    assert (RU_ENTRY_LSB + RU_IDX_W == RU_WINDOW_BIT)
    else $fatal(1, "ru window does not fit the address map");
    assert (LATENCY < 2 ** LATENCY_VALUE_W && LATENCY_CHAINS >= LATENCY_VALUE_W)
    else $fatal(1, "latency does not fit its field");
    assert (APRIORI_WAIT + AP_WAIT_W <= APRIORI_GAIN)
    else $fatal(1, "a priori wait limit overlaps the gain");
    assert (APRIORI_GAIN + GAIN_A_W < APB_DATA_W)
    else $fatal(1, "a priori gain does not fit its register");
    assert (COUNTERS <= 2 ** COUNT_INDEX_W)
    else $fatal(1, "counters do not fit their address block");
  end

  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_pready && !o_pslverr && !o_irq;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);

  property p_error_with_ready;
    @(posedge i_clk) o_pslverr |-> o_pready && apb_access;
  endproperty
  a_error_with_ready :
  assert property (p_error_with_ready);

  property p_ru_read_waits;
    @(posedge i_clk) disable iff (!i_rst_n) apb_access && ru_read |-> o_pready == ru_wait_r;
  endproperty
  a_ru_read_waits :
  assert property (p_ru_read_waits);

  property p_locked_while_pending;
    @(posedge i_clk) disable iff (!i_rst_n)
        pending_r |-> !(write_done && (sel_ru || sel_gain || sel_clip || sel_deadline || sel_apriori));
  endproperty
  a_locked_while_pending :
  assert property (p_locked_while_pending);

  property p_commit_refused_while_pending;
    @(posedge i_clk) disable iff (!i_rst_n)
        pending_r && transfer_done && i_pwrite && sel_ctrl && merged[CTRL_COMMIT] |-> o_pslverr && !commit_request;
  endproperty
  a_commit_refused_while_pending :
  assert property (p_commit_refused_while_pending);

  property p_shadow_stable_while_pending;
    @(posedge i_clk) disable iff (!i_rst_n) pending_r |=> $stable(
        {shadow_gain_r, shadow_clip_r, shadow_deadline_r, shadow_ap_enable_r, shadow_ap_gain_r, shadow_ap_wait_r}
    );
  endproperty
  a_shadow_stable_while_pending :
  assert property (p_shadow_stable_while_pending);

  // the a priori enable and gain move only with a commit, and take the shadow values
  property p_apriori_only_at_commit;
    @(posedge i_clk) disable iff (!i_rst_n) !commit_apply |=> $stable(
        {ap_enable_r, ap_gain_r, ap_wait_r}
    );
  endproperty
  a_apriori_only_at_commit :
  assert property (p_apriori_only_at_commit);

  property p_apriori_applied;
    @(posedge i_clk) disable iff (!i_rst_n) commit_apply |=> ap_enable_r == $past(
        shadow_ap_enable_r
    ) && ap_gain_r == $past(
        shadow_ap_gain_r
    ) && ap_wait_r == $past(
        shadow_ap_wait_r
    );
  endproperty
  a_apriori_applied :
  assert property (p_apriori_applied);

  // the port is armed by a completed ctrl write with AP_ARM set, and a refused commit takes AP_ARM with it
  property p_arm_on_write;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_ap_arm == (apb_access && o_pready && i_pwrite && sel_ctrl && merged[CTRL_AP_ARM] && !o_pslverr);
  endproperty
  a_arm_on_write :
  assert property (p_arm_on_write);

  property p_arm_refused_with_commit;
    @(posedge i_clk) disable iff (!i_rst_n) pending_r && sel_ctrl && merged[CTRL_COMMIT] |-> !o_ap_arm;
  endproperty
  a_arm_refused_with_commit :
  assert property (p_arm_refused_with_commit);

  c_arm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ap_arm);
  c_arm_while_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ap_arm && pending_r);
  c_arm_with_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ap_arm && commit_request);
  c_arm_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && o_pslverr && sel_ctrl && merged[CTRL_COMMIT] && merged[CTRL_AP_ARM]);
  c_time_out_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ap_time_out);

  property p_apply_clears_pending;
    @(posedge i_clk) disable iff (!i_rst_n) commit_apply |=> !pending_r;
  endproperty
  a_apply_clears_pending :
  assert property (p_apply_clears_pending);

  property p_irq_event_sticks;
    @(posedge i_clk) disable iff (!i_rst_n) irq_event != '0 |=> (irq_status_r & $past(
        irq_event
    )) == $past(
        irq_event
    );
  endproperty
  a_irq_event_sticks :
  assert property (p_irq_event_sticks);

  // the chain-count field reads 0 on the 4-chain build, as on parts that predate it
  property p_latency_word;
    @(posedge i_clk) disable iff (!i_rst_n)
        sel_latency |-> read_data[APB_DATA_W-1:LATENCY_CHAINS+CHAINS_W] == '0 &&
        (N_RX != 4 || read_data[LATENCY_CHAINS+:CHAINS_W] == '0);
  endproperty
  a_latency_word :
  assert property (p_latency_word);

  property p_apb_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {o_pready, o_pslverr, o_irq, o_commit_pending, o_ap_enable, o_ap_enable_shadow}
    );
  endproperty
  a_apb_known :
  assert property (p_apb_known);
`endif

endmodule
