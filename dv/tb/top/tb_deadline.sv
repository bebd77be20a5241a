module tb_deadline
  import hsd_pkg::*;
  import tb_pkg::*;
  import tb_util_pkg::*;
(
    input logic                               clk,
    input longint unsigned                    cycle,
    input logic                               rst_n,
    input logic                               start_left,
    input logic                               llr_tvalid,
    input logic                               llr_tready,
    input logic            [ LLR_TUSER_W-1:0] llr_tuser,
    input logic                               llr_tlast,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic            [  APB_ADDR_W-1:0] paddr,
    input logic            [  APB_DATA_W-1:0] pwdata,
    input logic            [APB_DATA_W/8-1:0] pstrb,
    input logic                               pready,
    input logic                               irq
);

  localparam int N_TIMER = 4;
  localparam int PULSE_DELAY = 2;
  localparam int IRQ_DEADLINE = 2;
  localparam int IRQ_TIMER = 3;
  localparam int N_IRQ = 5;
  localparam int COUNTER_DEADLINE = 6;
  localparam logic [APB_DATA_W-1:0] TIMING_FLAGS = (1 << IRQ_DEADLINE) | (1 << IRQ_TIMER);

  typedef struct {
    longint unsigned start;
    longint unsigned deadline;
    bit timed;
  } symbol_t;

  // register state after the events of one cycle
  typedef struct {
    longint unsigned cycle;
    bit miss_flag;
    bit overflow_flag;
    logic [N_IRQ-1:0] enable;
    int unsigned count;
    int unsigned last_count;
  } snapshot_t;

  string phase_name;
  bit active;
  int deadlines[$];
  int unsigned started;
  symbol_t flight[$];
  bit output_open;
  longint unsigned miss_due[$];
  longint unsigned overflow_due[$];
  snapshot_t state;
  snapshot_t history[$];
  bit level_before[2];
  bit irq_episode;

  // tallies of one phase
  int unsigned misses;
  int unsigned meets;
  int unsigned overflows;
  int unsigned margin_early;
  int unsigned margin_exact;
  int unsigned margin_late;

  initial begin
    phase_name = "";
    active = 0;
    clear_state(0);
  end

  function automatic void clear_state(input longint unsigned when);
    flight.delete();
    output_open = 0;
    miss_due.delete();
    overflow_due.delete();
    state = '{cycle: when, miss_flag: 0, overflow_flag: 0, enable: '0, count: 0, last_count: 0};
    history.delete();
    history.push_back(state);
    level_before = '{0, 0};
    irq_episode  = 0;
  endfunction

  task automatic begin_phase(input string name, input string directory);
    phase_name = name;
    deadlines = read_values({directory, "/deadlines.txt"});
    started = 0;
    misses = 0;
    meets = 0;
    overflows = 0;
    margin_early = 0;
    margin_exact = 0;
    margin_late = 0;
    clear_state(cycle);
    active = 1;
  endtask

  // needs: comma-separated outcomes that the phase must produce, or "-"
  task automatic end_phase(input bit was_cut, input string needs);
    $display(
        "%s: deadline outcomes %0d met, %0d missed, %0d timer overflows, last beat 1 before %0d, at %0d, 1 after %0d",
        phase_name, meets, misses, overflows, margin_early, margin_exact, margin_late);
    if (!was_cut) begin
      check(started == deadlines.size(), $sformatf(
            "%s: %0d symbol starts left the data slice, the model has %0d", phase_name, started, deadlines.size()));
      check(miss_due.size() == 0 && overflow_due.size() == 0, $sformatf(
            "%s: deadline events still due at the end of the phase", phase_name));
    end
    if (needs != "-") begin
      if (tb_pkg::has_word(needs, "miss"))
        check(misses > 0, $sformatf("%s: no symbol missed its deadline", phase_name));
      if (tb_pkg::has_word(needs, "meet"))
        check(meets > 0, $sformatf("%s: no timed symbol met its deadline", phase_name));
      if (tb_pkg::has_word(needs, "edge"))
        check(margin_early > 0 && margin_exact > 0 && margin_late > 0, $sformatf(
              "%s: last LLR beats 1 before, at and 1 after a deadline: %0d, %0d, %0d",
              phase_name,
              margin_early,
              margin_exact,
              margin_late
              ));
      if (tb_pkg::has_word(needs, "overflow"))
        check(overflows > 0, $sformatf("%s: no symbol overflowed the timers", phase_name));
    end
    active = 0;
  endtask

  function automatic int timed_in_flight();
    int count;
    count = 0;
    foreach (flight[i]) if (flight[i].timed) count++;
    return count;
  endfunction

  function automatic void end_symbol();
    symbol_t done;
    done = flight.pop_front();
    output_open = 0;
    if (!done.timed) return;
    if (cycle <= done.start + done.deadline) meets++;
    if (cycle + 1 == done.start + done.deadline) margin_early++;
    if (cycle == done.start + done.deadline) margin_exact++;
    if (cycle == done.start + done.deadline + 1) margin_late++;
  endfunction

  function automatic bit level(input snapshot_t snapshot);
    return (snapshot.miss_flag && snapshot.enable[IRQ_DEADLINE]) || (snapshot.overflow_flag && snapshot.enable[IRQ_TIMER]);
  endfunction

  // state after the events of cycle when
  function automatic snapshot_t at(input longint unsigned when);
    for (int i = history.size() - 1; i >= 0; i--) if (history[i].cycle <= when) return history[i];
    return history[0];
  endfunction

  // the bits of a read that the testbench predicts, for a read whose setup phase is in cycle setup
  function automatic logic [APB_DATA_W-1:0] read_mask(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] word;
    word = {address[APB_ADDR_W-1:2], 2'b00};
    if (word == REG_IRQ_STATUS) return TIMING_FLAGS;
    if (word == REG_COUNT + APB_ADDR_W'(4 * COUNTER_DEADLINE)) return '1;
    if (word == REG_LAST_COUNT + APB_ADDR_W'(4 * COUNTER_DEADLINE)) return '1;
    return '0;
  endfunction

  function automatic logic [APB_DATA_W-1:0] read_value(input logic [APB_ADDR_W-1:0] address,
                                                       input longint unsigned setup);
    snapshot_t held;
    logic [APB_ADDR_W-1:0] word;
    held = at(setup - 1);
    word = {address[APB_ADDR_W-1:2], 2'b00};
    if (word == REG_IRQ_STATUS)
      return (APB_DATA_W'(held.miss_flag) << IRQ_DEADLINE) | (APB_DATA_W'(held.overflow_flag) << IRQ_TIMER);
    if (word == REG_COUNT + APB_ADDR_W'(4 * COUNTER_DEADLINE)) return held.count;
    return held.last_count;
  endfunction

  // the irq contribution of the deadline flags as seen by o_irq in the cycle after the edge of cycle
  // when, where a flag set in that cycle may or may not show yet; returns 0, 1, or 2 for either
  function automatic int irq_level(input longint unsigned when, input logic [N_IRQ-1:0] enable);
    snapshot_t current, earlier;
    bit level_now, level_then;
    current = at(when);
    earlier = at(when - 1);
    current.enable = enable;
    earlier.enable = enable;
    level_now = level(current);
    level_then = level(earlier);
    return level_now == level_then ? int'(level_now) : 2;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (active) clear_state(cycle);
    end else if (active) begin
      bit miss_now, overflow_now, restart;
      snapshot_t previous;
      previous = state;
      restart  = 0;

      // o_irq follows the flags within one cycle
      if (level_before[0] && level_before[1]) begin
        if (!irq_episode) check(irq === 1'b1, $sformatf("%s: o_irq low with a deadline flag enabled", phase_name));
        else if (irq !== 1'b1) fail($sformatf("%s: o_irq low with a deadline flag enabled", phase_name));
        irq_episode = 1;
      end else irq_episode = 0;

      // A symbol starts when its first tone leaves the data slice, which the scoreboard reports one edge later.
      // The ends of that cycle have freed their timers, and those of this cycle must not, so it comes first.
      if (start_left) begin
        symbol_t symbol;
        symbol.start = cycle - 1;
        symbol.deadline = 0;
        symbol.timed = 0;
        if (started < deadlines.size()) symbol.deadline = longint'(deadlines[started]);
        else fail($sformatf("%s: symbol start %0d has no deadline from the model", phase_name, started));
        started++;
        if (symbol.deadline != 0) begin
          if (timed_in_flight() >= N_TIMER) begin
            overflow_due.push_back(symbol.start + longint'(PULSE_DELAY));
            overflows++;
          end else symbol.timed = 1;
        end
        flight.push_back(symbol);
      end

      // symbols end at the llr port
      if (llr_tvalid && llr_tready) begin
        if (llr_tuser[LU_TONE+:TONE_W] == '0) begin
          if (output_open) end_symbol();
          if (flight.size() == 0) fail($sformatf("%s: tone 0 left the llr port before its start beat", phase_name));
          else output_open = 1;
        end
        if (llr_tlast) begin
          if (output_open) end_symbol();
          else fail($sformatf("%s: llr tlast outside a symbol", phase_name));
        end
        restart = llr_tuser[LU_PPDU];
      end

      // deadlines passing with the symbol still in flight
      foreach (flight[i]) begin
        if (flight[i].timed && cycle == flight[i].start + flight[i].deadline) begin
          miss_due.push_back(cycle + longint'(PULSE_DELAY));
          misses++;
        end
      end

      // one pulse per cycle
      miss_now = miss_due.size() > 0 && miss_due[0] <= cycle;
      if (miss_now) void'(miss_due.pop_front());
      overflow_now = overflow_due.size() > 0 && overflow_due[0] <= cycle;
      if (overflow_now) void'(overflow_due.pop_front());

      // registers
      if (restart) begin
        state.last_count = state.count;
        state.count = 0;
      end
      if (miss_now && state.count != '1) state.count++;
      if (psel && penable && pready && pwrite) begin
        logic [APB_ADDR_W-1:0] word;
        logic [APB_DATA_W-1:0] mask;
        word = {paddr[APB_ADDR_W-1:2], 2'b00};
        for (int b = 0; b < APB_DATA_W / 8; b++) mask[8*b+:8] = {8{pstrb[b]}};
        if (word == REG_IRQ_STATUS) begin
          if (pwdata[IRQ_DEADLINE] && mask[IRQ_DEADLINE]) state.miss_flag = 0;
          if (pwdata[IRQ_TIMER] && mask[IRQ_TIMER]) state.overflow_flag = 0;
        end
        if (word == REG_IRQ_ENABLE)
          state.enable = (state.enable & ~mask[N_IRQ-1:0]) | (pwdata[N_IRQ-1:0] & mask[N_IRQ-1:0]);
      end
      if (miss_now) state.miss_flag = 1;
      if (overflow_now) state.overflow_flag = 1;
      state.cycle = cycle;
      if (state.miss_flag != previous.miss_flag || state.overflow_flag != previous.overflow_flag ||
          state.enable != previous.enable || state.count != previous.count || state.last_count != previous.last_count)
        history.push_back(state);
      level_before[1] = level_before[0];
      level_before[0] = level(state);
    end
  end

endmodule
