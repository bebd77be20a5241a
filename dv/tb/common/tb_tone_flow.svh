// verilog_syntax: parse-as-module-body
// the including bench declares NAME, INDEX_NAME, LATENCY, VALID_PERCENT, clk, rst_n, freeze, live, passed, failed,
// done, tone_count, dut_valid and out_valid, and the tasks present and check_tone

int     next_tone;
int     presented;
int     checked;
int     lost;
int     pending    [$];
longint accepted_at[$];

function automatic void tally(bit ok, string what, int tone, int index);
  if (ok) passed++;
  else begin
    failed++;
    $error("%s: tone %0d %s %0d: %s", NAME, tone, INDEX_NAME, index, what);
  end
endfunction

// stimulus and the scoreboard, one tone per unfrozen cycle at most
always @(posedge clk) begin
  if (!rst_n) begin
    lost <= lost + pending.size() + int'(dut_valid);
    pending.delete();
    accepted_at.delete();
    dut_valid <= 1'b0;
  end else if (!freeze) begin
    if (out_valid) begin
      if (pending.size() == 0) tally(0, "output without input", -1, -1);
      else begin
        tally(live - accepted_at[0] == longint'(LATENCY), "latency", pending[0], -1);
        check_tone(pending[0]);
        void'(pending.pop_front());
        void'(accepted_at.pop_front());
        checked <= checked + 1;
      end
    end
    if (dut_valid) begin
      pending.push_back(presented);
      accepted_at.push_back(live);
    end
    if (next_tone < tone_count && $urandom_range(99) < VALID_PERCENT) begin
      present(next_tone);
      presented <= next_tone;
      next_tone <= next_tone + 1;
      dut_valid <= 1'b1;
    end else begin
      dut_valid <= 1'b0;
    end
  end
end

initial begin
  next_tone = 0;
  checked = 0;
  lost = 0;
  dut_valid = 1'b0;
end

assign done = rst_n && next_tone == tone_count && !dut_valid && pending.size() == 0;
