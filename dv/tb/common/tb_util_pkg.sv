package tb_util_pkg;

  typedef longint token_row_t[];
  typedef token_row_t token_table_t[];
  typedef int value_list_t[$];

  function automatic string vector_dir();
    string dir;
    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "+vecdir=DIR is required");
    return dir;
  endfunction

  function automatic string vector_path(string name);
    return {vector_dir(), "/", name, ".txt"};
  endfunction

  // a row count, then that many rows of decimal tokens, or with counted clear, rows up to the end of the file
  function automatic token_table_t read_tokens(string path, int row_tokens, bit counted = 1);
    token_table_t rows;
    token_row_t found[$];
    token_row_t row;
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if (counted) begin
      if ($fscanf(fd, "%d", count) != 1) $fatal(1, "%s: bad header", path);
      rows = new[count];
      for (int index = 0; index < count; index++) rows[index] = read_row(fd, path, row_tokens, 0);
    end else begin
      forever begin
        row = read_row(fd, path, row_tokens, 1);
        if (row.size() == 0) break;
        found.push_back(row);
      end
      rows = new[found.size()];
      foreach (found[index]) rows[index] = found[index];
    end
    $fclose(fd);
    return rows;
  endfunction

  // an empty row where the file ends before the row and may_end is set
  function automatic token_row_t read_row(int fd, string path, int row_tokens, bit may_end);
    token_row_t row;
    int status;
    row = new[row_tokens];
    for (int token = 0; token < row_tokens; token++) begin
      status = $fscanf(fd, "%d", row[token]);
      if (status == -1 && token == 0 && may_end) begin
        row.delete();
        return row;
      end
      if (status == -1) $fatal(1, "%s: short vector file", path);
      if (status != 1) $fatal(1, "%s: cannot parse token %0d of a row", path, token);
    end
    return row;
  endfunction

  // one decimal value a line, no count
  function automatic value_list_t read_values(string path);
    token_table_t rows;
    value_list_t  values;
    rows = read_tokens(path, 1, 0);
    foreach (rows[index]) values.push_back(int'(rows[index][0]));
    return values;
  endfunction

  // entry count of the hex vector files in dir
  function automatic int read_count(string dir, int max_count);
    int fd;
    int count;
    fd = $fopen({dir, "/count.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/count.txt", dir);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "bad count.txt");
    $fclose(fd);
    if (count < 1 || count > max_count) $fatal(1, "count %0d out of range", count);
    return count;
  endfunction

  // every tone sent is either checked or lost in a reset
  function automatic bit tones_accounted(int checked, int lost, int sent);
    if (checked + lost == sent && checked > 0) return 1'b1;
    $error("%0d tones checked and %0d lost in reset of %0d sent", checked, lost, sent);
    return 1'b0;
  endfunction

  function automatic void account(int checked, int lost, int sent, inout int passed, inout int failed);
    if (tones_accounted(checked, lost, sent)) passed++;
    else failed++;
  endfunction

  task automatic finish_run(int passed, int failed, string name);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "%s test failed", name);
    $finish;
  endtask

  class xorshift_random;
    logic [31:0] state;

    function new(logic [31:0] seed);
      state = seed;
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function bit percent(int chance);
      return (next() % 100) < chance;
    endfunction
  endclass

  // expected occupancy of each pipeline stage
  class stage_line #(
      int DEPTH = 1
  );
    bit valid[DEPTH];
    int index[DEPTH];
    int discarded;

    function new();
      foreach (valid[s]) valid[s] = 1'b0;
      discarded = 0;
    endfunction

    // the last stage was presented, and checked, before the reset
    function void flush();
      for (int s = 0; s < DEPTH; s++) begin
        if (valid[s] && s < DEPTH - 1) discarded++;
        valid[s] = 1'b0;
      end
    endfunction

    function void shift(bit in_valid, int in_index);
      for (int s = DEPTH - 1; s > 0; s--) begin
        valid[s] = valid[s-1];
        index[s] = index[s-1];
      end
      valid[0] = in_valid;
      index[0] = in_index;
    endfunction

    function bit last_valid();
      return valid[DEPTH-1];
    endfunction

    function int last_index();
      return index[DEPTH-1];
    endfunction
  endclass

  // Per-tone latency through a data slice. A tone leaves the slice in the first cycle after its input cycle and
  // after the tone before it left that does not follow an output stall, and its llr beat is presented latency - 1
  // cycles later plus the output stalls from that cycle on. The input cycle is the data beat's acceptance unless a
  // derived class names a later one. Symbols that pass with no gap, no stall and no later input are timed whole.
  typedef struct {
    int beat;
    int tone;
    longint unsigned fields;
    longint unsigned accepted;
    bit symbol_end;
    bit symbol_unbroken;
    longint unsigned symbol_first;
    longint unsigned symbol_stalls_before;
    bit left;
    longint unsigned left_cycle;
    longint unsigned left_stalls;
  } tone_timing_t;

  typedef struct {
    bit    ok;
    string what;
  } check_result_t;

  class latency_meter;
    int tones;
    int latency;
    longint unsigned stall_count;
    int unsigned tones_measured;
    int unsigned tones_moved;
    int latency_min;
    int latency_max;
    int unsigned symbols_timed;

    // outcomes of the checks since the caller last took them
    check_result_t results[$];

    // tones from acceptance to their llr beat, those from next_leave on still in the data slice
    tone_timing_t in_flight[$];
    int next_leave;
    bit head_presented;
    bit stall_before;
    bit any_left;
    longint unsigned last_left;

    // state of the data port
    bit in_symbol;
    int tone;
    int beats_accepted;
    longint unsigned symbol_fields;
    longint unsigned symbol_first;
    longint unsigned symbol_stalls_before;
    longint unsigned previous_accept;
    bit symbol_unbroken;
    bit symbol_moved;

    // events of the last sample: a start tone left, with its fields
    bit start_left;
    longint unsigned start_left_fields;

    // acceptance cycles of the other input port
    longint unsigned side_cycles[$];

    function new(int symbol_tones);
      tones = symbol_tones;
      latency = -1;
      stall_count = 0;
      tones_measured = 0;
      tones_moved = 0;
      latency_min = 0;
      latency_max = 0;
      symbols_timed = 0;
      tone = 0;
      symbol_fields = 0;
      symbol_first = 0;
      symbol_stalls_before = 0;
      previous_accept = 0;
      symbol_unbroken = 0;
      symbol_moved = 0;
      clear();
    endfunction

    function void clear();
      in_flight.delete();
      side_cycles.delete();
      next_leave = 0;
      head_presented = 0;
      stall_before = 0;
      any_left = 0;
      last_left = 0;
      in_symbol = 0;
      beats_accepted = 0;
      start_left = 0;
    endfunction

    function void note(bit ok, string what);
      results.push_back('{ok, what});
    endfunction

    // tones in the data slice after the last sample
    function int slice_count();
      return in_flight.size() - next_leave;
    endfunction

    // the first cycle in which the next head is the head
    function longint unsigned head_from(input tone_timing_t record);
      if (any_left && last_left >= record.accepted) return last_left + 1;
      return record.accepted + 1;
    endfunction

    // the input cycle of a tone that is the head from cycle head; known clear while it cannot be named yet
    virtual function void input_cycle(input tone_timing_t record, input longint unsigned head,
                                      output longint unsigned from, output bit known);
      from  = record.accepted;
      known = 1;
    endfunction

    // a tone is the data head in the cycle after cycle and its input cycle is not before that cycle
    function bit head_waits_next(longint unsigned cycle);
      longint unsigned from;
      bit known;
      if (next_leave >= in_flight.size()) return 0;
      input_cycle(in_flight[next_leave], head_from(in_flight[next_leave]), from, known);
      return !known || from > cycle;
    endfunction

    // checks on a tone as it leaves
    virtual function void left(input tone_timing_t record);
    endfunction

    // one clock edge out of reset, the acceptances first; fields are the start beat's tag fields, name and beat
    // only label the failures
    function void sample (longint unsigned cycle, bit data_accepted, bit data_start, bit data_last,
                          longint unsigned data_fields, bit side_accepted, bit llr_valid, bit llr_ready, string name,
                          int unsigned beat);
      if (data_accepted) accept(cycle, data_start, data_last, data_fields);
      if (side_accepted) side_cycles.push_back(cycle);
      leave(cycle);
      if (llr_valid) begin
        if (!head_presented) begin
          head_presented = 1;
          if (in_flight.size() == 0)
            note(0, $sformatf("%s: llr beat %0d presented with no data beat in flight", name, beat));
          else measure(cycle, in_flight[0], name, beat);
        end
        if (llr_ready) begin
          head_presented = 0;
          if (in_flight.size() > 0) begin
            void'(in_flight.pop_front());
            if (next_leave > 0) next_leave--;
          end
        end else begin
          stall_count++;
        end
      end
      stall_before = llr_valid && !llr_ready;
    endfunction

    function void accept(longint unsigned cycle, bit start, bit last, longint unsigned fields);
      tone_timing_t record;
      bit emit;
      emit = 0;
      if (start) begin
        in_symbol = 1;
        tone = 0;
        symbol_fields = fields;
        symbol_first = cycle;
        symbol_stalls_before = stall_count;
        symbol_unbroken = 1;
        emit = 1;
      end else if (in_symbol) begin
        tone++;
        if (cycle != previous_accept + 1) symbol_unbroken = 0;
        emit = 1;
      end
      previous_accept = cycle;
      if (emit) begin
        record.beat = beats_accepted;
        record.tone = tone;
        record.fields = symbol_fields;
        record.accepted = cycle;
        record.symbol_end = tone == tones - 1;
        record.symbol_unbroken = symbol_unbroken;
        record.symbol_first = symbol_first;
        record.symbol_stalls_before = symbol_stalls_before;
        record.left = 0;
        record.left_cycle = 0;
        record.left_stalls = 0;
        in_flight.push_back(record);
        if (last || tone == tones - 1) in_symbol = 0;
      end
      beats_accepted++;
    endfunction

    // at most one tone leaves the data slice in a cycle, never in the cycle after an output stall
    function void leave(longint unsigned cycle);
      longint unsigned from;
      bit known;
      start_left = 0;
      if (next_leave >= in_flight.size() || stall_before) return;
      if (in_flight[next_leave].accepted >= cycle) return;
      input_cycle(in_flight[next_leave], head_from(in_flight[next_leave]), from, known);
      if (!known || from >= cycle) return;
      in_flight[next_leave].left = 1;
      in_flight[next_leave].left_cycle = cycle;
      in_flight[next_leave].left_stalls = stall_count;
      if (in_flight[next_leave].tone == 0) begin
        start_left = 1;
        start_left_fields = in_flight[next_leave].fields;
      end
      any_left  = 1;
      last_left = cycle;
      left(in_flight[next_leave]);
      next_leave++;
    endfunction

    function void measure(longint unsigned cycle, tone_timing_t record, string name, int unsigned beat);
      int measured;
      longint unsigned stalls;
      if (record.tone == 0) symbol_moved = 0;
      if (!record.left) begin
        note(0, $sformatf(
             "%s: llr beat %0d (data beat %0d, tone %0d) presented in cycle %0d before its tone could leave the data slice (accepted %0d)",
             name,
             beat,
             record.beat,
             record.tone,
             cycle,
             record.accepted
             ));
        return;
      end
      if (record.left_cycle != record.accepted + 1) begin
        tones_moved++;
        symbol_moved = 1;
      end
      stalls   = stall_count - record.left_stalls;
      measured = int'(cycle - record.left_cycle - stalls) + 1;
      if (tones_measured == 0) begin
        latency_min = measured;
        latency_max = measured;
      end else begin
        if (measured < latency_min) latency_min = measured;
        if (measured > latency_max) latency_max = measured;
      end
      tones_measured++;
      if (measured == latency) note(1, "");
      else
        note(0, $sformatf(
             "%s: llr beat %0d (data beat %0d, tone %0d) measured latency %0d (data accepted %0d, left the data slice %0d, presented %0d, %0d stalls), expected %0d",
             name,
             beat,
             record.beat,
             record.tone,
             measured,
             record.accepted,
             record.left_cycle,
             cycle,
             stalls,
             latency
             ));
      if (record.symbol_end && record.symbol_unbroken && !symbol_moved && stall_count == record.symbol_stalls_before)
      begin
        symbols_timed++;
        if (cycle - record.symbol_first + 1 == longint'(tones) + longint'(latency)) note(1, "");
        else
          note(0, $sformatf(
               "%s: symbol took %0d cycles from first acceptance to last output, want %0d",
               name,
               cycle - record.symbol_first + 1,
               tones + latency
               ));
      end
    endfunction
  endclass

endpackage
