module tb_port_checks
  import hsd_pkg::*;
  import tb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    registered,
    input  logic                    ch_tvalid,
    input  logic                    ch_tready,
    input  logic                    data_tvalid,
    input  logic                    data_tready,
    input  logic [DATA_TUSER_W-1:0] data_tuser,
    input  logic                    ap_tvalid,
    input  logic                    ap_tready,
    input  logic [  AP_TDATA_W-1:0] ap_tdata,
    input  logic [  AP_TKEEP_W-1:0] ap_tkeep,
    input  logic [  AP_TUSER_W-1:0] ap_tuser,
    input  logic                    ap_tlast,
    input  logic                    llr_tvalid,
    input  logic                    llr_tready,
    input  logic [ LLR_TDATA_W-1:0] llr_tdata,
    input  logic [ LLR_TKEEP_W-1:0] llr_tkeep,
    input  logic [ LLR_TUSER_W-1:0] llr_tuser,
    input  logic                    llr_tlast,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [  APB_DATA_W-1:0] prdata,
    input  logic                    pready,
    input  logic                    pslverr,
    input  logic                    irq,
    input  logic                    time_out_end,
    input  logic                    head_waits,
    input  logic                    ppdu_left,
    input  logic [  PPDU_NUM_W-1:0] current_ppdu,
    output logic                    ap_enable_term
);

  // checks start once the first reset edge has passed, before which four-state outputs are unknown
  bit reset_seen;
  initial reset_seen = 0;
  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1;

  wire out_stall = llr_tvalid && !llr_tready;

  function automatic bit lane_keep_legal(input logic [LANE_LLR-1:0] keep);
    case (keep)
      12'h000, 12'h001, 12'h003, 12'h00F, 12'h03F, 12'h0FF, 12'h3FF, 12'hFFF: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit llr_bytes_legal(input logic [LLR_TDATA_W-1:0] data, input logic [LLR_TKEEP_W-1:0] keep,
                                         input logic no_channel);
    for (int i = 0; i < LLR_TKEEP_W; i++) begin
      logic [7:0] value;
      value = data[8*i+:8];
      if (!keep[i] || no_channel) begin
        if (value != 8'h00) return 0;
      end else if (value == 8'h00 || value == 8'h80) return 0;
    end
    return 1;
  endfunction

  function automatic bit lanes_consistent(input logic [LLR_TKEEP_W-1:0] keep, input logic [N_STREAM-1:0] lane_valid);
    for (int lane = 0; lane < N_STREAM; lane++) begin
      logic [LANE_LLR-1:0] lane_keep;
      lane_keep = keep[lane*LANE_LLR+:LANE_LLR];
      if (!lane_keep_legal(lane_keep)) return 0;
      if (lane_valid[lane] != (lane_keep != '0)) return 0;
    end
    return 1;
  endfunction

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !ch_tready && !data_tready && !ap_tready && !llr_tvalid &&
      !pready && !irq)
  else fail("a port is active while reset is asserted");

  a_known_controls :
  assert property (@(posedge clk) reset_seen |-> !$isunknown(
      {ch_tready, data_tready, ap_tready, llr_tvalid, pready, irq}
  ))
  else
    fail($sformatf(
         "unknown control output: ch_tready %b data_tready %b ap_tready %b llr_tvalid %b pready %b irq %b",
         ch_tready,
         data_tready,
         ap_tready,
         llr_tvalid,
         pready,
         irq
         ));

  // llr stream
  a_llr_known :
  assert property (@(posedge clk) reset_seen && llr_tvalid |-> !$isunknown(
      {llr_tdata, llr_tkeep, llr_tuser, llr_tlast}
  ))
  else fail("unknown value on a presented llr beat");

  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> llr_tvalid && $stable(
      llr_tdata
  ) && $stable(
      llr_tkeep
  ) && $stable(
      llr_tuser
  ) && $stable(
      llr_tlast
  ))
  else fail("llr beat changed or withdrawn during a stall");

  a_llr_bytes :
  assert property (@(posedge clk) rst_n && llr_tvalid |-> llr_bytes_legal(
      llr_tdata, llr_tkeep, llr_tuser[LU_NO_CHANNEL]
  ))
  else fail("llr byte value breaks the tkeep and zero rules");

  a_llr_lanes :
  assert property (@(posedge clk) rst_n && llr_tvalid |-> lanes_consistent(
      llr_tkeep, llr_tuser[LU_LANE_VALID+:N_STREAM]
  ))
  else fail("llr lane valid bits and tkeep disagree");

  a_llr_last_tone :
  assert property (@(posedge clk) rst_n && llr_tvalid && llr_tuser[LU_TONE+:TONE_W] == TONE_W'(N_TONE - 1) |-> llr_tlast)
  else fail("tone 4095 left without tlast");

  a_llr_ppdu_tone :
  assert property (@(posedge clk) rst_n && llr_tvalid && llr_tuser[LU_PPDU] |->
      llr_tuser[LU_TONE+:TONE_W] == '0 && llr_tuser[LU_SYMBOL+:SYMCNT_W] == '0)
  else fail("ppdu flag on a tone other than tone 0 of symbol 0");

  // input handshakes
  a_data_ready_after_stall :
  assert property (@(posedge clk) rst_n && out_stall ##1 rst_n |-> !data_tready)
  else fail("data tready high in the cycle after an output stall");

  a_ap_ready_after_stall :
  assert property (@(posedge clk) rst_n && out_stall ##1 rst_n |-> !ap_tready)
  else fail("a priori tready high in the cycle after an output stall");

  // head_waits: by the scoreboard's model of the data slice, the data head of this cycle cannot be decided in it
  a_data_ready_head :
  assert property (@(posedge clk) reset_seen && rst_n && head_waits |-> !data_tready)
  else fail("data tready high while the data head cannot leave");

  wire marked_accept = data_tvalid && data_tready && data_tuser[DU_START] && data_tuser[DU_MARK];

  a_ch_ready :
  assert property (@(posedge clk) rst_n && !registered && !ch_tready |-> marked_accept)
  else fail("channel tready low without reset or a marked start beat");

  // with registered readiness, channel tready falls only once the two-entry slice is full, which takes a beat
  // accepted behind a first beat whose claim is held by a swap, by a data beat refused for its pair or by a
  // refused marked start
  a_ch_ready_slice :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && registered && !ch_tready |-> $past(
      !ch_tready
  ) || $past(
      ch_tvalid && ch_tready
  ) && ($past(
      marked_accept
  ) || $past(
      data_tvalid && !data_tready, 2
  ) || $past(
      data_tvalid && !data_tready && data_tuser[DU_START] && data_tuser[DU_MARK]
  )))
  else fail("channel tready low without a held claim behind a full slice");

  a_ready_after_reset :
  assert property (@(posedge clk) registered && $rose(rst_n) |-> ch_tready && data_tready)
  else fail("a tready low in the first cycle after reset");

  // a priori enable term: the active enable, or the shadow one of a pending commit, followed here from the
  // apb writes and the ppdu-start tones, which the scoreboard reports one cycle after they leave the data slice
  bit shadow_enable;
  bit active_enable;
  bit commit_pending;
  initial begin
    shadow_enable  = 0;
    active_enable  = 0;
    commit_pending = 0;
  end

  wire [APB_ADDR_W-1:0] apb_word = {paddr[APB_ADDR_W-1:2], 2'b00};
  wire apb_write_done = psel && penable && pready && pwrite && !pslverr;
  wire enable_any = active_enable || (commit_pending && shadow_enable);
  assign ap_enable_term = enable_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_enable  <= 0;
      active_enable  <= 0;
      commit_pending <= 0;
    end else begin
      if (apb_write_done && apb_word == REG_APRIORI && pstrb[0]) shadow_enable <= pwdata[0];
      if (apb_write_done && apb_word == REG_CTRL && pstrb[0] && pwdata[0]) commit_pending <= 1;
      if (ppdu_left && commit_pending) begin
        active_enable  <= shadow_enable;
        commit_pending <= 0;
      end
    end
  end

  // a priori port flushing, below
  bit flushing;
  bit arming;
  bit timed_out;
  int unsigned discarded_after_time_out;

  // A priori slice: bit k of slice_counts is set while k beats in the slice agree with every o_ap_tready seen
  // since reset. Without the enable term, and with none in the two cycles before or from a write of this
  // cycle, no data head can take or drop an entry, so an entry leaves exactly when its ppdu field is earlier
  // than the current ppdu, the second only behind the first. Otherwise any number of entries may leave. In the
  // cycle after an output stall o_ap_tready is low whatever the count.
  logic [2:0] slice_counts;
  logic [PPDU_NUM_W-1:0] newest_ppdu;
  logic [PPDU_NUM_W-1:0] older_ppdu;
  bit [1:0] enable_before;
  bit stall_before;

  function automatic bit ppdu_earlier(input logic [PPDU_NUM_W-1:0] field, input logic [PPDU_NUM_W-1:0] current);
    return ap_tag_order('{ppdu: field, symbol: '0, tone: '0}, '{ppdu: current, symbol: '0, tone: '0}) < 0;
  endfunction

  wire ap_taken = ap_tvalid && ap_tready;
  wire enable_write = apb_write_done && (apb_word == REG_APRIORI || apb_word == REG_CTRL);
  wire slice_quiet = !enable_any && enable_before == '0 && !enable_write;
  wire [2:0] slice_agrees = stall_before ? slice_counts : slice_counts & (ap_tready ? 3'b011 : 3'b100);

  // after a failure the counts restart from what the port shows, so each disagreement is reported once
  wire [2:0] slice_from = slice_agrees != '0 ? slice_agrees : (ap_tready ? 3'b011 : 3'b100);

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_counts  <= 3'b001;
      newest_ppdu   <= '0;
      older_ppdu    <= '0;
      enable_before <= '0;
      stall_before  <= 0;
    end else begin
      logic [2:0] next;
      int left;
      next = '0;
      for (int count = 0; count < 3; count++) begin
        if (slice_from[count]) begin
          if (count == 0) next[int'(ap_taken)] = 1;
          else if (slice_quiet) begin
            left = 0;
            if (ppdu_earlier(count == 2 ? older_ppdu : newest_ppdu, current_ppdu)) begin
              left = 1;
              if (count == 2 && ppdu_earlier(newest_ppdu, current_ppdu)) left = 2;
            end
            if (count - left + int'(ap_taken) <= 2) next[count-left+int'(ap_taken)] = 1;
          end else begin
            for (int remaining = 0; remaining <= count; remaining++)
            if (remaining + int'(ap_taken) <= 2) next[remaining+int'(ap_taken)] = 1;
          end
        end
      end
      slice_counts <= flushing || time_out_end ? 3'b001 : next;
      if (ap_taken) begin
        older_ppdu  <= newest_ppdu;
        newest_ppdu <= ap_tuser[AU_PPDU+:PPDU_NUM_W];
      end
      enable_before <= {enable_before[0], enable_any};
      stall_before  <= out_stall;
    end
  end

  // Reset and a time-out set the port flushing. An AP_ARM write that completes while it flushes ends the flush
  // at the end of the first cycle from its own on without a presented a priori beat or a time-out. Beats taken
  // while flushing are discarded, so the slice stays empty and o_ap_tready high.
  wire arm = apb_write_done && apb_word == REG_CTRL && pstrb[0] && pwdata[1];
  wire flush_ends = flushing && (arming || arm) && !ap_tvalid && !time_out_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1;
      arming <= 0;
      timed_out <= 0;
      discarded_after_time_out <= 0;
    end else begin
      flushing <= time_out_end || (flushing && !flush_ends);
      arming   <= flushing && (arming || arm) && !flush_ends;
      if (time_out_end) timed_out <= 1;
      if (flushing && ap_taken && timed_out) discarded_after_time_out <= discarded_after_time_out + 1;
    end
  end

  a_ap_ready_slice :
  assert property (@(posedge clk) reset_seen && rst_n |-> slice_agrees != '0)
  else
    fail($sformatf(
         "a priori tready %b agrees with no slice count %b, enable term %b, current ppdu %0d, last ppdu fields %0d %0d",
         ap_tready,
         slice_counts,
         enable_any,
         current_ppdu,
         older_ppdu,
         newest_ppdu
         ));

  // the testbench's own source never changes or withdraws a beat that waits
  a_ap_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ap_tvalid && !ap_tready |=> ap_tvalid && $stable(
      ap_tdata
  ) && $stable(
      ap_tkeep
  ) && $stable(
      ap_tuser
  ) && $stable(
      ap_tlast
  ))
  else fail("the a priori source changed a beat that was waiting");

  // apb, where the ru window may read unwritten macro words
  a_apb_known :
  assert property (@(posedge clk) rst_n && psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || apb_region(
      paddr
  ) == REGION_RU_WINDOW || !$isunknown(
      prdata
  )))
  else fail($sformatf("unknown apb response, prdata %h pslverr %b", prdata, pslverr));

endmodule
