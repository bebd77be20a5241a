module tb_cover
  import hsd_pkg::*;
  import tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ch_tvalid,
    input logic                    ch_tready,
    input logic [  CH_TUSER_W-1:0] ch_tuser,
    input logic                    data_tvalid,
    input logic                    data_tready,
    input logic [DATA_TUSER_W-1:0] data_tuser,
    input logic                    data_tlast,
    input logic                    ap_tvalid,
    input logic                    ap_tready,
    input logic [  AP_TUSER_W-1:0] ap_tuser,
    input logic                    ap_tlast,
    input logic                    llr_tvalid,
    input logic                    llr_tready,
    input logic [ LLR_TDATA_W-1:0] llr_tdata,
    input logic [ LLR_TKEEP_W-1:0] llr_tkeep,
    input logic [ LLR_TUSER_W-1:0] llr_tuser,
    input logic                    llr_tlast,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    irq,
    input logic                    ap_enable_term
);

  wire ch_beat = rst_n && ch_tvalid && ch_tready;
  wire data_beat = rst_n && data_tvalid && data_tready;
  wire llr_beat = rst_n && llr_tvalid && llr_tready;
  wire out_stall = rst_n && llr_tvalid && !llr_tready;
  wire apb_done = rst_n && psel && penable && pready;
  wire marked_start = data_beat && data_tuser[DU_START] && data_tuser[DU_MARK];
  wire ap_beat = rst_n && ap_tvalid && ap_tready;
  wire ppdu_start = marked_start && data_tuser[DU_PPDU];
  wire ap_tag_t ap_now = ap_tag(ap_tuser);
  wire ap_first_tone = ap_now.tone == '0;

  localparam int APB_REGISTER_READ = 0;
  localparam int APB_REGISTER_WRITE = 1;
  localparam int APB_REGISTER_REFUSED = 2;
  localparam int APB_COUNTER_READ = 3;
  localparam int APB_RU_READ = 4;
  localparam int APB_RU_WRITE = 5;
  localparam int APB_RU_REFUSED = 6;
  localparam int APB_UNMAPPED_READ = 7;
  localparam int APB_UNMAPPED_WRITE = 8;
  localparam int APB_OTHER = 9;

  function automatic int apb_outcome(input apb_region_e region, input logic write, input logic error);
    case (region)
      REGION_REGISTER: return !write ? APB_REGISTER_READ : error ? APB_REGISTER_REFUSED : APB_REGISTER_WRITE;
      REGION_COUNTER: return !write ? APB_COUNTER_READ : APB_OTHER;
      REGION_RU_WINDOW: return !write ? APB_RU_READ : error ? APB_RU_REFUSED : APB_RU_WRITE;
      default: return write ? APB_UNMAPPED_WRITE : APB_UNMAPPED_READ;
    endcase
  endfunction

  function automatic int lane_llrs(input logic [LLR_TKEEP_W-1:0] keep, input int lane);
    return $countones(keep[lane*LANE_LLR+:LANE_LLR]);
  endfunction

  function automatic bit any_magnitude(input logic [LLR_TDATA_W-1:0] data, input logic [LLR_TKEEP_W-1:0] keep,
                                       input int magnitude);
    for (int i = 0; i < LLR_TKEEP_W; i++) begin
      if (keep[i] && (data[8*i+:8] == 8'(magnitude) || data[8*i+:8] == 8'(-magnitude))) return 1;
    end
    return 0;
  endfunction

  // llr beats
  covergroup llr_beat_cg with function sample (
      int streams,
      int lane0,
      int lane3,
      bit ppdu_tone,
      bit no_channel,
      bit last_tone,
      bit saturated,
      bit unit,
      bit skipped
  );
    streams_cp: coverpoint streams {bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    lane0_cp: coverpoint lane0 {
      bins off = {0};
      bins bpsk = {1};
      bins qpsk = {2};
      bins qam16 = {4};
      bins qam64 = {6};
      bins qam256 = {8};
      bins qam1k = {10};
      bins qam4k = {12};
    }
    lane3_cp: coverpoint lane3 {bins off = {0}; bins qpsk = {2}; bins qam4k = {12};}
    ppdu_cp: coverpoint ppdu_tone {bins set = {1};}
    no_channel_cp: coverpoint no_channel {bins set = {1};}
    last_cp: coverpoint last_tone {bins set = {1};}
    saturated_cp: coverpoint saturated {bins set = {1};}
    unit_cp: coverpoint unit {bins set = {1};}
    skipped_cp: coverpoint skipped {bins set = {1};}
  endgroup

  // stall runs at the llr port
  covergroup stall_cg with function sample (int length);
    length_cp: coverpoint length {
      bins one = {1};
      bins two_three = {[2 : 3]};
      bins short_run = {[4 : 15]};
      bins medium_run = {[16 : 255]};
      bins long_run = {[256 : $]};
    }
  endgroup

  // data beats
  covergroup data_beat_cg with function sample (
      bit start_flag, bit mark_flag, bit ppdu_flag, bit skip_flag, bit last_flag, bit refused
  );
    flags_cp: coverpoint {
      start_flag, mark_flag, ppdu_flag
    } {
      bins tone = {3'b000, 3'b001, 3'b010, 3'b011};
      bins symbol = {3'b100};
      bins ppdu_without_mark = {3'b101};
      bins midamble = {3'b110};
      bins ppdu_start = {3'b111};
    }
    skip_cp: coverpoint skip_flag {bins set = {1};}
    last_cp: coverpoint last_flag {bins set = {1};}
    refused_cp: coverpoint refused {bins held = {1};}
  endgroup

  // apb transfers, one bin per legal outcome since crosses cannot exclude bins here
  covergroup apb_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins register_read = {APB_REGISTER_READ};
      bins register_write = {APB_REGISTER_WRITE};
      bins register_refused = {APB_REGISTER_REFUSED};
      bins counter_read = {APB_COUNTER_READ};
      bins ru_read = {APB_RU_READ};
      bins ru_write = {APB_RU_WRITE};
      bins ru_refused = {APB_RU_REFUSED};
      bins unmapped_read = {APB_UNMAPPED_READ};
      bins unmapped_write = {APB_UNMAPPED_WRITE};
    }
  endgroup

  llr_beat_cg llr_beat_cov = new();
  stall_cg stall_cov = new();
  data_beat_cg data_beat_cov = new();
  apb_cg apb_cov = new();

  int stall_run;
  initial stall_run = 0;

  // hits of the readiness cover points in the current phase, which a phase can require
  int unsigned claim_behind_swap;
  int unsigned channel_slice_full;
  int unsigned data_held_by_channel;
  int unsigned wait_released_by_cut;
  int unsigned apriori_early;
  int unsigned apriori_met;
  int unsigned data_held_by_apriori;
  int unsigned apriori_first_cycle;
  int unsigned apriori_repeat;
  int unsigned apriori_skip;
  int unsigned apriori_ahead;
  int apriori_absent_run;
  bit ap_valid_before;
  bit data_valid_before;
  bit reset_before;
  bit first_beat_before;
  bit refused_before;
  bit stall_before;
  int released_window;

  function automatic void clear_hits();
    claim_behind_swap = 0;
    channel_slice_full = 0;
    data_held_by_channel = 0;
    wait_released_by_cut = 0;
    apriori_early = 0;
    apriori_met = 0;
    data_held_by_apriori = 0;
    apriori_first_cycle = 0;
    apriori_repeat = 0;
    apriori_skip = 0;
    apriori_ahead = 0;
  endfunction

  initial begin
    clear_hits();
    first_beat_before = 0;
    refused_before = 0;
    stall_before = 0;
    released_window = 0;
    apriori_absent_run = 0;
    ap_valid_before = 0;
    data_valid_before = 0;
    reset_before = 1;
  end

  // the a priori tag taken last, and the current ppdu: the field of the last start beat accepted, 0 after reset
  ap_tag_t ap_taken;
  bit ap_taken_valid;
  logic [PPDU_NUM_W-1:0] data_ppdu;
  bit data_open;
  int data_tone;
  logic [SYMCNT_W-1:0] open_symbol;

  // a priori head of a ppdu taken while no data beat is presented, kept until the next data beat is presented
  bit ap_head_waiting;
  logic [PPDU_NUM_W-1:0] ap_head_ppdu;

  wire ap_repeats = ap_taken_valid && ap_tag_order(ap_now, ap_taken) <= 0;
  wire ap_skips = ap_taken_valid && ap_now.ppdu == ap_taken.ppdu && ap_now.symbol == ap_taken.symbol &&
      ap_now.tone > ap_taken.tone + TONE_W'(1);
  wire ap_next_ppdu = data_open && ap_now.ppdu == data_ppdu + PPDU_NUM_W'(1);
  wire ap_earlier_ppdu = ap_tag_order(
      '{ppdu: ap_now.ppdu, symbol: '0, tone: '0}, '{ppdu: data_ppdu, symbol: '0, tone: '0}
  ) < 0;
  wire ap_head_ahead = rst_n && ap_head_waiting && data_tvalid && data_tuser[DU_START] && data_tuser[DU_MARK] &&
      data_tuser[DU_PPDU] && data_tuser[DU_PPDU_NUM+:PPDU_NUM_W] == ap_head_ppdu;

  // a priori hits: a tone-0 beat taken with no data beat presented, a tone-0 beat met by a data start beat, a
  // data beat refused for eight cycles while no a priori beat is presented and the output runs, a beat
  // taken in the first cycle after reset, a beat taken whose tag repeats or falls below the one before, a beat
  // that skips tones of its symbol, and a ppdu start beat presented after its a priori head
  always @(posedge clk) begin
    reset_before <= !rst_n;
    if (!rst_n) begin
      apriori_absent_run <= 0;
      ap_valid_before <= 0;
      data_valid_before <= 0;
      ap_taken_valid <= 0;
      data_ppdu <= '0;
      data_open <= 0;
      data_tone <= 0;
      ap_head_waiting <= 0;
    end else begin
      if (ap_beat && ap_first_tone && !data_tvalid) apriori_early++;
      if (ap_head_ahead) apriori_ahead++;
      if (data_tvalid) ap_head_waiting <= 0;
      else if (ap_beat && ap_first_tone && ap_now.symbol == '0) begin
        ap_head_waiting <= 1;
        ap_head_ppdu <= ap_now.ppdu;
      end
      if (ap_tvalid && ap_first_tone && data_tvalid && data_tuser[DU_START] && !ap_valid_before && !data_valid_before)
        apriori_met++;
      if (ap_beat && ap_repeats) apriori_repeat++;
      if (ap_beat && ap_skips) apriori_skip++;
      if (ap_beat) begin
        ap_taken <= ap_now;
        ap_taken_valid <= 1;
      end
      if (data_beat && data_tuser[DU_START]) data_ppdu <= data_tuser[DU_PPDU_NUM+:PPDU_NUM_W];
      if (data_beat && data_tuser[DU_START]) open_symbol <= data_tuser[DU_SYMBOL+:SYMCNT_W];
      if (data_beat && (data_tuser[DU_START] || data_open)) begin
        data_tone <= data_tuser[DU_START] ? 0 : data_tone + 1;
        data_open <= !data_tlast && (data_tuser[DU_START] || data_tone < N_TONE - 2);
      end
      if (data_tvalid && !data_tready && !ap_tvalid && !stall_before) begin
        if (apriori_absent_run == 7) data_held_by_apriori++;
        apriori_absent_run <= apriori_absent_run + 1;
      end else apriori_absent_run <= 0;
      if (reset_before && ap_beat) apriori_first_cycle++;
      ap_valid_before   <= ap_tvalid;
      data_valid_before <= data_tvalid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_beat_before <= 0;
      refused_before <= 0;
      stall_before <= 0;
      released_window <= 0;
    end else begin
      if (first_beat_before && marked_start) claim_behind_swap++;
      if (!ch_tready) channel_slice_full++;
      if (data_tvalid && !data_tready && refused_before && !stall_before) data_held_by_channel++;
      if (data_beat && released_window > 0) wait_released_by_cut++;
      first_beat_before <= ch_beat && ch_tuser[0];
      refused_before <= data_tvalid && !data_tready;
      stall_before <= out_stall;
      if (data_tvalid && !data_tready && ch_beat && ch_tuser[0]) released_window <= 3;
      else if (released_window > 0) released_window <= released_window - 1;
    end
  end

  function automatic string hits();
    return $sformatf(
        "claim behind swap %0d, channel slice full %0d, data held by channel %0d, wait released by cut %0d, a priori early %0d, a priori met %0d, data held by a priori %0d, a priori first cycle %0d, a priori repeat %0d, a priori skip %0d, a priori head ahead of ppdu start %0d",
        claim_behind_swap,
        channel_slice_full,
        data_held_by_channel,
        wait_released_by_cut,
        apriori_early,
        apriori_met,
        data_held_by_apriori,
        apriori_first_cycle,
        apriori_repeat,
        apriori_skip,
        apriori_ahead
    );
  endfunction

  always @(posedge clk) begin
    if (llr_beat)
      llr_beat_cov.sample($countones(llr_tuser[LU_LANE_VALID+:N_STREAM]), lane_llrs(llr_tkeep, 0), lane_llrs(
                          llr_tkeep, 3), llr_tuser[LU_PPDU], llr_tuser[LU_NO_CHANNEL], llr_tlast, any_magnitude(
                          llr_tdata, llr_tkeep, LLR_MAX), any_magnitude(llr_tdata, llr_tkeep, 1), llr_tkeep == '0);
    if (out_stall) stall_run <= stall_run + 1;
    else begin
      if (stall_run > 0) stall_cov.sample(stall_run);
      stall_run <= 0;
    end
    if (rst_n && data_tvalid)
      data_beat_cov.sample(data_tuser[DU_START], data_tuser[DU_MARK], data_tuser[DU_PPDU], data_tuser[DU_SKIP],
                           data_tlast, !data_tready);
    if (apb_done) apb_cov.sample(apb_outcome(apb_region(paddr), pwrite, pslverr));
  end

  // meetings and boundaries
  c_stall_on_accept :
  cover property (@(posedge clk) out_stall && data_beat);
  c_claim_behind_swap :
  cover property (@(posedge clk) ch_beat && ch_tuser[0] ##1 marked_start);
  c_channel_slice_full :
  cover property (@(posedge clk) rst_n && $past(rst_n) && !ch_tready);
  c_wait_released_by_cut :
  cover property (@(posedge clk) rst_n && data_tvalid && !data_tready && ch_beat && ch_tuser[0] ##[1:3] data_beat);
  c_set_start_with_mark :
  cover property (@(posedge clk) marked_start && ch_tvalid && ch_tuser[0]);
  c_stall_after_mark_1 :
  cover property (@(posedge clk) marked_start ##1 out_stall);
  c_stall_after_mark_2 :
  cover property (@(posedge clk) marked_start ##2 out_stall);
  c_stall_after_mark_3 :
  cover property (@(posedge clk) marked_start ##3 out_stall);
  c_single_stall :
  cover property (@(posedge clk) !out_stall ##1 out_stall ##1 !out_stall && llr_tvalid);
  c_data_held_by_channel :
  cover property (@(posedge clk) rst_n && data_tvalid && !data_tready && $past(
      rst_n && data_tvalid && !data_tready
  ) && !$past(
      out_stall
  ));
  c_midamble_while_frozen :
  cover property (@(posedge clk)
      rst_n && data_tvalid && data_tuser[DU_START] && data_tuser[DU_MARK] && !data_tuser[DU_PPDU] && out_stall);
  c_apb_wait_state :
  cover property (@(posedge clk) rst_n && psel && penable && !pready);
  c_irq_rise :
  cover property (@(posedge clk) rst_n && $rose(irq));

  // a priori port
  c_ap_taken_while_frozen :
  cover property (@(posedge clk) ap_beat && out_stall);
  c_ap_with_ppdu_start :
  cover property (@(posedge clk) ap_beat && ppdu_start);
  c_ap_before_ppdu_start :
  cover property (@(posedge clk) ap_head_ahead);
  c_ap_ready_rise :
  cover property (@(posedge clk) rst_n && $rose(ap_tready));
  c_ap_taken_without_enable :
  cover property (@(posedge clk) ap_beat && !ap_enable_term);
  c_ap_full_without_enable :
  cover property (@(posedge clk) rst_n && ap_tvalid && !ap_tready && !ap_enable_term);
  c_ap_waits :
  cover property (@(posedge clk) rst_n && ap_tvalid && !ap_tready ##1 ap_beat);
  c_ap_stream_end :
  cover property (@(posedge clk) ap_beat && ap_tlast);
  c_ap_stream_end_early :
  cover property (@(posedge clk) ap_beat && ap_tlast && ap_now.tone != TONE_W'(N_TONE - 1));
  c_ap_tag_repeat :
  cover property (@(posedge clk) ap_beat && ap_repeats);
  c_ap_tag_skip :
  cover property (@(posedge clk) ap_beat && ap_skips);
  c_ap_next_ppdu_early :
  cover property (@(posedge clk) ap_beat && ap_next_ppdu);
  c_ap_earlier_ppdu :
  cover property (@(posedge clk) ap_beat && ap_earlier_ppdu);
  c_data_cut_by_mistake :
  cover property (@(posedge clk) data_beat && data_open && data_tuser[DU_START] &&
      data_tuser[DU_SYMBOL+:SYMCNT_W] == open_symbol && data_tuser[DU_PPDU_NUM+:PPDU_NUM_W] == data_ppdu);
  c_data_cut_by_next_symbol :
  cover property (@(posedge clk) data_beat && data_open && data_tuser[DU_START] &&
      data_tuser[DU_SYMBOL+:SYMCNT_W] != open_symbol);
  c_data_held_by_apriori :
  cover property (@(posedge clk) rst_n && apriori_absent_run == 8);
  c_ap_reset_refuses :
  cover property (@(posedge clk) !rst_n && ap_tvalid);
  c_ap_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 ap_beat);

  // resets
  c_reset_in_traffic :
  cover property (@(posedge clk) llr_tvalid && data_tvalid ##1 !rst_n);
  c_reset_refuses_data :
  cover property (@(posedge clk) !rst_n && data_tvalid);
  c_reset_refuses_channel :
  cover property (@(posedge clk) !rst_n && ch_tvalid);
  c_data_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 data_beat);
  c_channel_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 ch_beat);
  c_apb_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 rst_n && psel && !penable ##1 apb_done);

endmodule
