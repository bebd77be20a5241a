module hsd_ingress_pairing
  import hsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // registers, now and after this cycle's write and commit
    input logic i_ap_enable,
    input logic i_ap_enable_shadow,
    input logic i_commit_pending,
    input logic i_ap_enable_next,
    input logic i_ap_enable_shadow_next,
    input logic i_commit_pending_next,

    // a priori port flushing, and a time-out or an arming write in this cycle
    input  logic i_ap_tvalid,
    input  logic i_time_out,
    input  logic i_arm,
    output logic o_flushing,
    output logic o_flushed_ppdu,

    // data head, and whether it leaves in this cycle
    input logic                  i_head_valid,
    input logic                  i_head_start,
    input logic                  i_head_ppdu,
    input logic                  i_head_cut,
    input logic                  i_head_last,
    input logic [PPDU_NUM_W-1:0] i_head_ppdu_number,
    input logic [  SYMCNT_W-1:0] i_head_symbol_number,
    input logic                  i_leave,

    // the tone at the data head in the next cycle, the head itself when it stays
    input logic i_next_valid,
    input logic i_next_is_head,
    input logic i_next_start,
    input logic i_next_ppdu,
    input logic i_next_cut,

    // current ppdu, the ppdu field of the last start that left, now and in the next cycle
    output logic [PPDU_NUM_W-1:0] o_current,
    output logic [PPDU_NUM_W-1:0] o_current_next,

    // the enable that applies to the head, and whether the head needs an a priori beat, now and in the next cycle
    // without this cycle's time-out
    output logic o_enable,
    output logic o_need,
    output logic o_need_next,
    output logic o_flushed_ppdu_next
);

  logic [PPDU_NUM_W-1:0] symbol_ppdu_r;
  logic [SYMCNT_W-1:0] symbol_number_r;

  // open cut-in symbol whose fields are not above those of the symbol it cut, every tone of it takes zero bytes
  logic mistaken_r;
  logic mistaken_nxt;
  logic [PPDU_NUM_W-1:0] cut_ppdu_ahead;
  logic cut_above;

  logic start_enable;
  logic start_flushed;
  logic tone_flushed;
  logic start_enable_next;
  logic flushing_kept;
  logic flushed_ppdu_kept;

  // Tones that leave while the port flushes, and later ones of a ppdu that timed out or started in a flush, take
  // zero bytes without the slice. Reset flags no ppdu, so a first stream that runs ahead of its start is kept.
  logic flushing_r;
  logic flushing_nxt;
  logic arming_r;
  logic arming;
  logic flush_end;
  logic flushed_ppdu_r;
  logic flushed_ppdu_nxt;

  // the head that timed out takes zero bytes whenever it leaves, and its ppdu start does not end the flushed ppdu
  logic timed_out_r;
  logic timed_out_nxt;

  // a ppdu start that applies a commit already uses the shadow enable
  assign start_enable = (i_head_ppdu && i_commit_pending) ? i_ap_enable_shadow : i_ap_enable;
  assign o_enable = i_head_start ? start_enable : i_ap_enable;

  assign tone_flushed = flushing_r || flushed_ppdu_r;
  assign start_flushed = flushing_r || (flushed_ppdu_r && !i_head_ppdu);

  always_comb begin
    if (i_head_start) begin
      o_need = !i_head_cut && start_enable && !start_flushed;
    end else begin
      o_need = i_ap_enable && !mistaken_r && !tone_flushed;
    end
    o_need = o_need && i_head_valid && !timed_out_r;
  end

  // An arming write ends the flush at the first cycle without an a priori beat, so beats queued before the port
  // are drained first.
  assign arming = flushing_r && (i_arm || arming_r);
  assign flush_end = arming && !i_ap_tvalid;
  assign flushing_nxt = i_time_out || (flushing_r && !flush_end);
  assign timed_out_nxt = (i_time_out || timed_out_r) && !i_leave;

  always_comb begin
    flushed_ppdu_nxt = flushed_ppdu_r;
    if (i_leave && i_head_ppdu) begin
      flushed_ppdu_nxt = flushing_r || timed_out_r;
    end
    flushed_ppdu_nxt = flushed_ppdu_nxt || i_time_out;
  end

  // A cut-in start whose fields are not above those of the symbol it cuts zeroes the whole symbol, because its a
  // priori beats come before those of the cut symbol and may have been dropped as below its tones.
  assign cut_ppdu_ahead = i_head_ppdu_number - symbol_ppdu_r;
  assign cut_above = cut_ppdu_ahead == '0 ? i_head_symbol_number > symbol_number_r : !cut_ppdu_ahead[PPDU_NUM_W-1];

  // every start that leaves loads the flag, so a cut-in above it or an ordinary start clears it
  always_comb begin
    mistaken_nxt = mistaken_r;
    if (i_leave) begin
      mistaken_nxt = !i_head_last && (i_head_start ? i_head_cut && !cut_above : mistaken_r);
    end
  end

  // The need of the next head takes the flags after this cycle without its time-out, which leaves the head that
  // timed out in place and makes its need zero in any case.
  assign flushing_kept = flushing_r && !flush_end;
  assign flushed_ppdu_kept = (i_leave && i_head_ppdu) ? flushing_r || timed_out_r : flushed_ppdu_r;
  assign start_enable_next = (i_next_ppdu && i_commit_pending_next) ? i_ap_enable_shadow_next : i_ap_enable_next;

  always_comb begin
    if (i_next_start) begin
      o_need_next = !i_next_cut && start_enable_next && !(flushing_kept || (flushed_ppdu_kept && !i_next_ppdu));
    end else begin
      o_need_next = i_ap_enable_next && !mistaken_nxt && !(flushing_kept || flushed_ppdu_kept);
    end
    o_need_next = o_need_next && i_next_valid && !(i_next_is_head && timed_out_r);
  end

  assign o_current_next = (i_leave && i_head_start) ? i_head_ppdu_number : symbol_ppdu_r;
  assign o_flushed_ppdu_next = flushed_ppdu_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_ppdu_r   <= '0;
      symbol_number_r <= '0;
      mistaken_r      <= 1'b0;
      flushing_r      <= 1'b1;
      flushed_ppdu_r  <= 1'b0;
      arming_r        <= 1'b0;
      timed_out_r     <= 1'b0;
    end else begin
      if (i_leave && i_head_start) begin
        symbol_ppdu_r   <= i_head_ppdu_number;
        symbol_number_r <= i_head_symbol_number;
      end
      mistaken_r     <= mistaken_nxt;
      flushing_r     <= flushing_nxt;
      flushed_ppdu_r <= flushed_ppdu_nxt;
      arming_r       <= arming && !flush_end;
      timed_out_r    <= timed_out_nxt;
    end
  end

  assign o_current = symbol_ppdu_r;
  assign o_flushing = flushing_r;
  assign o_flushed_ppdu = flushed_ppdu_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic symbol_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_open_r <= 1'b0;
    end else if (i_leave) begin
      symbol_open_r <= !i_head_last;
    end
  end

  assert property (mistaken_r |-> symbol_open_r)
  else $error("hsd_ingress_pairing: mistaken cut-in flag without an open symbol");

  assert property (i_head_valid && i_head_cut |-> i_head_start && symbol_open_r)
  else $error("hsd_ingress_pairing: cut-in start at the head while no symbol is open");

  assert property (i_head_valid && !i_head_start |-> symbol_open_r)
  else $error("hsd_ingress_pairing: tone at the head outside a symbol");

  assert property (o_need |-> o_enable && !i_head_cut)
  else $error("hsd_ingress_pairing: the head needs a priori data that takes zero bytes without it");

  assert property (o_need |-> !flushing_r)
  else $error("hsd_ingress_pairing: the head needs a priori data while the port flushes");

  assert property (i_time_out |=> flushing_r && flushed_ppdu_r && timed_out_r)
  else $error("hsd_ingress_pairing: time-out without a flushed ppdu and a timed-out head");

  assert property (i_time_out |-> o_need && !i_leave)
  else $error("hsd_ingress_pairing: time-out without a waiting head that needs a priori data");

  assert property (i_leave |-> i_head_valid)
  else $error("hsd_ingress_pairing: leave without a head");

  assert property (i_leave && i_head_ppdu && !flushing_r && !timed_out_r |=> !flushed_ppdu_r || flushing_r)
  else $error("hsd_ingress_pairing: a ppdu start after the flush left its ppdu flushed");

  assert property (i_leave && i_head_ppdu && timed_out_r |=> flushed_ppdu_r)
  else $error("hsd_ingress_pairing: the ppdu start that timed out ended the flushed ppdu");

  assert property (timed_out_r |-> i_head_valid && !o_need)
  else $error("hsd_ingress_pairing: the head that timed out is gone or needs a priori data");

  assert property (arming_r |-> flushing_r)
  else $error("hsd_ingress_pairing: arming outside a flush");

  assert property (flushing_r && !flushing_nxt |-> (i_arm || arming_r) && !i_ap_tvalid)
  else $error("hsd_ingress_pairing: flush ended without arming or with an a priori beat presented");

  assert property (i_arm && !flushing_r |=> !arming_r)
  else $error("hsd_ingress_pairing: arming write outside a flush took effect");

  // The next values of the registers are those of the next cycle. The pending flag only matters where an enable
  // can be set, so a stand-in with both enables tied low may tie it.
  assert property ($past(
      i_rst_n
  ) |-> {i_ap_enable, i_ap_enable_shadow} == $past(
      {i_ap_enable_next, i_ap_enable_shadow_next}
  ))
  else $error("hsd_ingress_pairing: enables differ from their next values of the cycle before");

  assert property ($past(
      i_rst_n
  ) && $past(
      i_ap_enable_next || i_ap_enable_shadow_next
  ) |-> i_commit_pending == $past(
      i_commit_pending_next
  ))
  else $error("hsd_ingress_pairing: pending commit differs from its next value of the cycle before");

  assert property ($past(i_rst_n) && $past(!i_time_out) |-> o_need == $past(o_need_next))
  else $error("hsd_ingress_pairing: the head's need differs from the need foreseen for it");

  assert property (o_current == $past(o_current_next) || !$past(i_rst_n))
  else $error("hsd_ingress_pairing: current ppdu differs from the one foreseen");

  cover property (i_arm && flushing_r && !i_ap_tvalid);
  cover property (i_arm && flushing_r && i_ap_tvalid);
  cover property (arming_r && i_ap_tvalid);
  cover property (arming_r && !i_ap_tvalid);
  cover property (i_arm && !flushing_r);
  cover property (i_arm && i_leave && i_head_ppdu);
  cover property (timed_out_r && !flushing_r);
  cover property (timed_out_r && i_leave && i_head_ppdu && !flushing_r);
  cover property (timed_out_r && i_leave && !i_head_start);
  cover property (i_leave && i_head_ppdu && flushed_ppdu_r && !flushing_r);
  cover property (i_leave && i_head_start && !i_head_ppdu && flushed_ppdu_r && !flushing_r);
  cover property (i_leave && !i_head_start && i_ap_enable && flushed_ppdu_r && !flushing_r);

  cover property (i_leave && i_head_cut && mistaken_nxt && i_head_ppdu_number == symbol_ppdu_r &&
                  i_head_symbol_number == symbol_number_r);
  cover property (i_leave && i_head_cut && mistaken_nxt && i_head_ppdu_number == symbol_ppdu_r &&
                  i_head_symbol_number < symbol_number_r);
  cover property (i_leave && i_head_cut && mistaken_nxt && i_head_ppdu_number != symbol_ppdu_r);
  cover property (i_leave && i_head_cut && !mistaken_nxt && !i_head_last);
  cover property (i_leave && !i_head_start && mistaken_r);
  cover property (i_leave && i_head_start && i_head_ppdu_number != symbol_ppdu_r);
  cover property (i_head_valid && i_head_ppdu && i_commit_pending && i_ap_enable_shadow && !i_ap_enable && o_need);
`endif

endmodule
