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

endpackage
