// verilog_syntax: parse-as-module-body
// the including bench imports tb_tree_pkg and declares K, SURVIVOR_TOKENS, tones and out_survivors

// the K survivors of a tone against their expected tokens from base on
task automatic check_survivors(int tone, int base);
  for (int rank = 0; rank < K; rank++) begin
    int expected;
    bit valid;
    expected = base + rank * SURVIVOR_TOKENS;
    valid = tones[tone][expected] != 0;
    tally(out_survivors[rank].valid == valid, $sformatf("valid %0d, expected %0d", out_survivors[rank].valid, valid),
          tone, rank);
    if (valid) begin
      tally(out_survivors[rank].pd == PD_W'(tones[tone][expected+1]), $sformatf(
            "distance %0d, expected %0d", out_survivors[rank].pd, tones[tone][expected+1]), tone, rank);
      tally(path_matches(out_survivors[rank].path, tones[tone], expected + 2), "path", tone, rank);
    end
  end
endtask
