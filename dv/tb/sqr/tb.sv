module tb;

  import hsd_pkg::*;

  localparam int TAG_W = 16;
  localparam int SQR_DEPTH = hsd_sqr_pkg::sqr_depth(N_RX, N_STREAM);
  localparam int MAX_TONES = 2048;
  localparam longint WATCHDOG_CYCLES = 20000;
  localparam real R_LIMIT_DB = -50.0;
  localparam real QH_LIMIT_DB = -40.0;
  localparam real RECIP_LOW = -(2.0 ** -11) - 5.0e-5;
  localparam real RECIP_HIGH = 1.6e-5;
  localparam int GAP_TONES = 200;
  localparam int RESET_TONES = 60;
  localparam int AFTER_RESET_TONES = 40;
  localparam int REFRESH_TONES = 4096;
  localparam int REFRESH_TAG = 40000;

  // the stated depth, kept apart from the schedule function so that the refresh is timed against the text
  localparam int SPEC_SQR_DEPTH = hsd_pkg::SQR_DEPTH;

  typedef struct {
    int  order[N_STREAM];
    real r[2*N_STREAM*N_STREAM];
    real qh[2*N_STREAM*N_RX];
  } reference_t;

  typedef struct {
    int      tag;
    longint  cycle;
    record_t record;
    logic    overflow;
  } output_t;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               valid_in = 1'b0;
  logic    [N_RX*N_STREAM*CPLX_W-1:0] h_in = '0;
  logic    [                NV_W-1:0] nv_in = '0;
  logic    [               TAG_W-1:0] tag_in = '0;
  logic                               valid_out;
  record_t                            record_out;
  logic    [               TAG_W-1:0] tag_out;
  logic                               overflow_out;

  hsd_sqr #(
      .TAG_W(TAG_W)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (valid_in),
      .i_h       (h_in),
      .i_nv      (nv_in),
      .i_tag     (tag_in),
      .o_valid   (valid_out),
      .o_record  (record_out),
      .o_tag     (tag_out),
      .o_overflow(overflow_out)
  );

  // the two saturating roundings alone, driven past their limits
  localparam int ROUND_IN_W = hsd_sqr_pkg::PROD_W + 2;
  localparam int MERGE_ELEMENTS = N_STREAM + N_RX - 1;
  localparam int ROUND_CASES = 200;
  localparam int MERGE_CASES = 100;

  logic signed [ROUND_IN_W-1:0] round_in[4];
  hsd_sqr_pkg::elem_t round_upper;
  hsd_sqr_pkg::elem_t round_lower;
  logic round_overflow;
  hsd_sqr_pkg::elem_t [MERGE_ELEMENTS-1:0] merge_row;
  hsd_sqr_pkg::carry_t merge_out;

  hsd_sqr_round #(
      .IN_W(ROUND_IN_W)
  ) u_round_check (
      .i_clk     (clk),
      .i_upper_re(round_in[0]),
      .i_upper_im(round_in[1]),
      .i_lower_re(round_in[2]),
      .i_lower_im(round_in[3]),
      .o_upper   (round_upper),
      .o_lower   (round_lower),
      .o_overflow(round_overflow)
  );

  hsd_sqr_merge #(
      .COLUMN(0)
  ) u_merge_check (
      .i_clk     (clk),
      .i_row     (merge_row),
      .i_r_diag  ('0),
      .i_overflow(1'b0),
      .i_carry   ('0),
      .o_carry   (merge_out)
  );

  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", message);
    end
  endtask

  // cycle counter and watchdog
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // vectors
  int         tones;
  int         nv_code       [MAX_TONES];
  int         h_part        [MAX_TONES] [2*N_RX*N_STREAM];
  real        norm_ext      [MAX_TONES];
  int         sort_order    [MAX_TONES] [       N_STREAM];
  int         near_tie      [MAX_TONES];
  int         first_ref     [MAX_TONES];
  int         ref_count     [MAX_TONES];
  reference_t refs          [        $];
  logic       model_overflow[MAX_TONES];
  record_t    model_record  [MAX_TONES];
  int         full_scale    [        $];

  task automatic read_vectors(input string directory);
    int vectors;
    int expected;
    int model;
    int status;
    reference_t entry;
    logic [REC_W-1:0] bits;
    vectors  = $fopen({directory, "/in.txt"}, "r");
    expected = $fopen({directory, "/ref.txt"}, "r");
    model    = $fopen({directory, "/model.txt"}, "r");
    if (vectors == 0 || expected == 0 || model == 0) $fatal(1, "cannot open vectors in %s", directory);
    tones = 0;
    while (!$feof(
        vectors
    )) begin
      status = $fscanf(vectors, "%d", nv_code[tones]);
      if (status != 1) break;
      for (int i = 0; i < 2 * N_RX * N_STREAM; i++) begin
        status = $fscanf(vectors, "%d", h_part[tones][i]);
        if (status != 1) $fatal(1, "short line %0d in in.txt", tones);
      end
      status = $fscanf(expected, "%f", norm_ext[tones]);
      if (status != 1) $fatal(1, "short ref.txt at tone %0d", tones);
      for (int i = 0; i < N_STREAM; i++) status = $fscanf(expected, "%d", sort_order[tones][i]);
      status = $fscanf(expected, "%d %d", near_tie[tones], ref_count[tones]);
      if (status != 2) $fatal(1, "bad ref.txt line %0d", tones);
      first_ref[tones] = refs.size();
      for (int k = 0; k < ref_count[tones]; k++) begin
        for (int i = 0; i < N_STREAM; i++) status = $fscanf(expected, "%d", entry.order[i]);
        foreach (entry.r[i]) status = $fscanf(expected, "%f", entry.r[i]);
        foreach (entry.qh[i]) status = $fscanf(expected, "%f", entry.qh[i]);
        if (status != 1) $fatal(1, "bad reference at tone %0d", tones);
        refs.push_back(entry);
      end
      status = $fscanf(model, "%d %h", model_overflow[tones], bits);
      if (status != 2) $fatal(1, "bad model.txt line %0d", tones);
      model_record[tones] = record_t'(bits);
      tones++;
    end
    $fclose(vectors);
    $fclose(expected);
    $fclose(model);

    // tones with two equal full-scale columns
    vectors = $fopen({directory, "/full_scale.txt"}, "r");
    if (vectors == 0) $fatal(1, "cannot open full_scale.txt in %s", directory);
    status = $fscanf(vectors, "%d", expected);
    if (status != 1 || expected == 0) $fatal(1, "full_scale.txt lists no tone");
    for (int i = 0; i < expected; i++) begin
      status = $fscanf(vectors, "%d", model);
      if (status != 1 || model < 0 || model >= tones) $fatal(1, "bad tone in full_scale.txt");
      full_scale.push_back(model);
    end
    $fclose(vectors);
  endtask

  // driver
  task automatic drive(input int tone, input int tag);
    for (int r = 0; r < N_RX; r++) begin
      for (int c = 0; c < N_STREAM; c++) begin
        h_in[CPLX_W*(N_STREAM*r+c)+:SAMPLE_W] <= SAMPLE_W'(h_part[tone][2*(N_STREAM*r+c)]);
        h_in[CPLX_W*(N_STREAM*r+c)+SAMPLE_W+:SAMPLE_W] <= SAMPLE_W'(h_part[tone][2*(N_STREAM*r+c)+1]);
      end
    end
    nv_in <= NV_W'(nv_code[tone]);
    tag_in <= TAG_W'(tag);
    valid_in <= 1'b1;
  endtask

  task automatic idle();
    valid_in <= 1'b0;
    h_in <= 'x;
    nv_in <= 'x;
    tag_in <= 'x;
  endtask

  // monitor
  output_t outputs[$];
  longint sent_cycle[int];

  always @(posedge clk) begin
    if (rst_n && valid_in) sent_cycle[int'(tag_in)] = cycle;
    if (rst_n && valid_out) outputs.push_back('{int'(tag_out), cycle, record_out, overflow_out});
  end

  // statistics
  int  dump = 0;
  real worst_r_db = -1000.0;
  real sum_r_db = 0.0;
  real worst_qh_db = -1000.0;
  int  accuracy_count = 0;
  int  tie_mismatch = 0;

  function automatic real to_db(input real ratio);
    return (ratio > 0.0) ? 10.0 * $log10(ratio) : -400.0;
  endfunction

  function automatic real recip_value(input recip_t value);
    return real'(value.mantissa) / real'(longint'(1) << (int'(value.exponent) + 12));
  endfunction

  function automatic real r_element(input record_t record, input int row, input int col, input bit imag);
    if (row == col) return imag ? 0.0 : real'(record.r_diag[row]) / 4.0;
    if (row > col) return 0.0;
    return imag ? real'(record.r_offdiag[offdiag_index(
        row, col
    )].im) / 4.0 : real'(record.r_offdiag[offdiag_index(
        row, col
    )].re) / 4.0;
  endfunction

  task automatic check_record(input int tone, input record_t record, input logic overflow, input string where);
    int match;
    bit same;
    bit seen[N_STREAM];
    bit distinct;
    real error;
    real total;
    real db;
    real relative;
    reference_t entry;

    // column order
    distinct = 1'b1;
    foreach (seen[i]) seen[i] = 1'b0;
    for (int i = 0; i < N_STREAM; i++) begin
      if (seen[record.perm[i]]) distinct = 1'b0;
      seen[record.perm[i]] = 1'b1;
    end
    check(distinct, $sformatf("%s tone %0d: perm is not a permutation", where, tone));
    match = -1;
    for (int k = 0; k < ref_count[tone]; k++) begin
      same = 1'b1;
      for (int i = 0; i < N_STREAM; i++) same &= (refs[first_ref[tone]+k].order[i] == int'(record.perm[i]));
      if (same && match < 0) match = k;
    end
    if (match > 0) tie_mismatch++;
    check(match >= 0, $sformatf(
          "%s tone %0d: perm %0d %0d %0d %0d, sort rule gives %0d %0d %0d %0d",
          where,
          tone,
          record.perm[0],
          record.perm[1],
          record.perm[2],
          record.perm[3],
          sort_order[tone][0],
          sort_order[tone][1],
          sort_order[tone][2],
          sort_order[tone][3]
          ));
    if (match < 0) return;
    entry = refs[first_ref[tone]+match];

    // r against numpy for this order
    error = 0.0;
    for (int row = 0; row < N_STREAM; row++) begin
      for (int col = 0; col < N_STREAM; col++) begin
        error += (r_element(record, row, col, 0) - entry.r[2*(N_STREAM*row+col)]) ** 2;
        error += (r_element(record, row, col, 1) - entry.r[2*(N_STREAM*row+col)+1]) ** 2;
      end
    end
    db = to_db(error / (norm_ext[tone] ** 2));
    check(db < R_LIMIT_DB, $sformatf("%s tone %0d: r error %0.1f dB", where, tone, db));
    if (where == "stream") begin
      worst_r_db = (db > worst_r_db) ? db : worst_r_db;
      sum_r_db += db;
      accuracy_count++;
    end

    // q^h block
    error = 0.0;
    total = 0.0;
    for (int row = 0; row < N_STREAM; row++) begin
      for (int col = 0; col < N_RX; col++) begin
        error += (real'(record.qh[row][col].re) / 16384.0 - entry.qh[2*(N_RX*row+col)]) ** 2;
        error += (real'(record.qh[row][col].im) / 16384.0 - entry.qh[2*(N_RX*row+col)+1]) ** 2;
        total += entry.qh[2*(N_RX*row+col)] ** 2 + entry.qh[2*(N_RX*row+col)+1] ** 2;
      end
    end
    db = to_db(error / total);
    check(db < QH_LIMIT_DB, $sformatf("%s tone %0d: qh error %0.1f dB", where, tone, db));
    if (where == "stream") worst_qh_db = (db > worst_qh_db) ? db : worst_qh_db;

    // diagonal and noise reciprocal
    for (int i = 0; i < N_STREAM; i++) begin
      check(record.r_diag[i] != '0, $sformatf("%s tone %0d: r_diag[%0d] is zero", where, tone, i));
    end
    relative = recip_value(record.inv_noise) * ((nv_code[tone] > 0) ? real'(nv_code[tone]) : 1.0) - 1.0;
    check(record.inv_noise.mantissa[RECIP_MANT_W-1] && relative >= RECIP_LOW && relative <= RECIP_HIGH, $sformatf(
          "%s tone %0d: 1/nv off by %e", where, tone, relative));
    check(record.noise_var === ((nv_code[tone] > 0) ? NV_W'(nv_code[tone]) : NV_W'(1)), $sformatf(
          "%s tone %0d: noise variance %0d for the code %0d", where, tone, record.noise_var, nv_code[tone]));
    check(overflow === 1'b0, $sformatf("%s tone %0d: overflow", where, tone));

    // every bit against the bit-true model
    check(record === model_record[tone] && overflow === model_overflow[tone], $sformatf(
          "%s tone %0d: record %h overflow %b, model gives %h overflow %b",
          where,
          tone,
          record,
          overflow,
          model_record[tone],
          model_overflow[tone]
          ));
  endtask

  logic stream_overflow[int];

  // every output with its latency, against the tones sent
  task automatic check_outputs(input int expected_count, input int tag_base, input string where,
                               ref record_t seen[int]);
    check(outputs.size() == expected_count, $sformatf(
          "%s: %0d outputs for %0d tones", where, outputs.size(), expected_count));
    foreach (outputs[i]) begin
      int tag;
      tag = outputs[i].tag;
      check(sent_cycle.exists(tag) && outputs[i].cycle - sent_cycle[tag] == longint'(SQR_DEPTH), $sformatf(
            "%s: tag %0d left after %0d cycles",
            where,
            tag,
            sent_cycle.exists(
                tag
            ) ? outputs[i].cycle - sent_cycle[tag] : -1
            ));
      check(i == 0 || outputs[i].tag > outputs[i-1].tag, $sformatf("%s: tag %0d out of order", where, tag));
      if (where == "stream") begin
        if (dump != 0) $fdisplay(dump, "%0d %0d %h", tag, outputs[i].overflow, outputs[i].record);
        check_record(tag - tag_base, outputs[i].record, outputs[i].overflow, where);
        seen[tag-tag_base] = outputs[i].record;
        stream_overflow[tag-tag_base] = outputs[i].overflow;
      end else begin
        check(seen.exists(tag - tag_base) && outputs[i].record == seen[tag-tag_base] && outputs[i].overflow === 1'b0,
              $sformatf("%s: tone %0d differs from its back-to-back record", where, tag - tag_base));
      end
    end
    outputs.delete();
    sent_cycle.delete();
  endtask

  task automatic check_roundings(input string directory);
    int file;
    int status;
    longint value;
    longint expected[2*MERGE_ELEMENTS];
    int overflow;
    logic signed [hsd_sqr_pkg::ELEM_W-1:0] seen[4];

    file = $fopen({directory, "/round.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open round.txt in %s", directory);
    for (int line = 0; line < ROUND_CASES; line++) begin
      for (int i = 0; i < 4; i++) begin
        status = $fscanf(file, "%d", value);
        round_in[i] <= ROUND_IN_W'(value);
      end
      for (int i = 0; i < 4; i++) status = $fscanf(file, "%d", expected[i]);
      status = $fscanf(file, "%d", overflow);
      if (status != 1) $fatal(1, "bad round.txt line %0d", line);
      @(posedge clk);
      @(negedge clk);
      seen = '{round_upper.re, round_upper.im, round_lower.re, round_lower.im};
      for (int i = 0; i < 4; i++) begin
        check(longint'(seen[i]) == expected[i], $sformatf(
              "round case %0d part %0d: %0d, expected %0d", line, i, seen[i], expected[i]));
      end
      check(round_overflow === 1'(overflow), $sformatf(
            "round case %0d: overflow %b, expected %0d", line, round_overflow, overflow));
    end
    $fclose(file);

    file = $fopen({directory, "/merge.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open merge.txt in %s", directory);
    for (int line = 0; line < MERGE_CASES; line++) begin
      for (int i = 0; i < 2 * MERGE_ELEMENTS; i++) begin
        status = $fscanf(file, "%d", value);
        if (i % 2 == 0) merge_row[i/2].re <= hsd_sqr_pkg::ELEM_W'(value);
        else merge_row[i/2].im <= hsd_sqr_pkg::ELEM_W'(value);
      end
      for (int i = 0; i < 2 * MERGE_ELEMENTS; i++) status = $fscanf(file, "%d", expected[i]);
      status = $fscanf(file, "%d", overflow);
      if (status != 1) $fatal(1, "bad merge.txt line %0d", line);
      @(posedge clk);
      @(negedge clk);
      for (int k = 0; k < MERGE_ELEMENTS; k++) begin
        logic signed [R_W-1:0] part[2];
        if (k < N_STREAM - 1) begin
          part = '{merge_out.record.r_offdiag[k].re, merge_out.record.r_offdiag[k].im};
        end else begin
          part = '{merge_out.record.qh[0][k-N_STREAM+1].re, merge_out.record.qh[0][k-N_STREAM+1].im};
        end
        for (int p = 0; p < 2; p++) begin
          check(longint'(part[p]) == expected[2*k+p], $sformatf(
                "merge case %0d element %0d part %0d: %0d, expected %0d", line, k, p, part[p], expected[2*k+p]));
        end
      end
      check(merge_out.overflow === 1'(overflow), $sformatf(
            "merge case %0d: overflow %b, expected %0d", line, merge_out.overflow, overflow));
    end
    $fclose(file);
  endtask

  // equal full-scale columns give the largest element and off-diagonal of R
  task automatic report_full_scale(ref record_t seen[int]);
    foreach (full_scale[i]) begin
      int tone;
      int largest;
      int part;
      tone = full_scale[i];
      largest = 0;
      if (!seen.exists(tone) || !stream_overflow.exists(tone)) begin
        check(0, $sformatf("full scale: tone %0d has no record", tone));
        continue;
      end
      for (int k = 0; k < N_OFFDIAG; k++) begin
        part = int'(seen[tone].r_offdiag[k].re);
        largest = (part > largest) ? part : (-part > largest) ? -part : largest;
        part = int'(seen[tone].r_offdiag[k].im);
        largest = (part > largest) ? part : (-part > largest) ? -part : largest;
      end
      check(stream_overflow[tone] === 1'b0 && model_overflow[tone] === 1'b0, $sformatf(
            "full scale: tone %0d overflow %b, model %b", tone, stream_overflow[tone], model_overflow[tone]));
      $display("full scale, equal columns: tone %0d, noise code %0d, largest r_offdiag part %0d, overflow %b", tone,
               nv_code[tone], largest, stream_overflow[tone]);
    end
  endtask

  // a whole channel set back to back, cycling through the vectors
  task automatic check_refresh();
    int misplaced;
    longint refresh_cycles;
    check(outputs.size() == REFRESH_TONES, $sformatf("refresh: %0d records for %0d tones", outputs.size(), REFRESH_TONES
          ));
    misplaced = 0;
    foreach (outputs[i]) begin
      int tag;
      tag = outputs[i].tag;
      if (tag != REFRESH_TAG + i || !sent_cycle.exists(
              tag
          ) || outputs[i].cycle - sent_cycle[tag] != longint'(SPEC_SQR_DEPTH) ||
              outputs[i].record !== model_record[i%tones] || outputs[i].overflow !== model_overflow[i%tones]) begin
        if (misplaced == 0)
          $display("refresh: first bad record %0d has tag %0d, left in cycle %0d", i, tag, outputs[i].cycle);
        misplaced++;
      end
    end
    check(misplaced == 0, $sformatf("refresh: %0d records out of order, late or unlike the model", misplaced));
    if (outputs.size() > 0 && sent_cycle.exists(REFRESH_TAG)) begin
      refresh_cycles = outputs[$].cycle - sent_cycle[REFRESH_TAG] + 1;
      $display("full refresh: %0d tones in %0d cycles from the first beat to the last record, want %0d + %0d",
               REFRESH_TONES, refresh_cycles, REFRESH_TONES, SPEC_SQR_DEPTH);
      check(refresh_cycles == longint'(REFRESH_TONES) + longint'(SPEC_SQR_DEPTH), $sformatf(
            "refresh took %0d cycles, want %0d", refresh_cycles, REFRESH_TONES + SPEC_SQR_DEPTH));
    end else begin
      check(0, "refresh: no record or no first beat to time");
    end
    outputs.delete();
    sent_cycle.delete();
  endtask

  record_t stream_records[int];

  initial begin
    string directory;
    string dump_name;
    int    sent;
    if (!$value$plusargs("vecdir=%s", directory)) $fatal(1, "missing +vecdir=DIR");
    if ($value$plusargs("dump=%s", dump_name)) dump = $fopen(dump_name, "w");
    read_vectors(directory);
    $display("%0d tones, depth %0d", tones, SQR_DEPTH);
    void'($urandom(1));

    check_roundings(directory);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // back to back
    for (int tone = 0; tone < tones; tone++) begin
      drive(tone, tone);
      @(posedge clk);
    end
    idle();
    repeat (SQR_DEPTH + 4) @(posedge clk);
    check_outputs(tones, 0, "stream", stream_records);
    report_full_scale(stream_records);

    // random gaps
    sent = 0;
    while (sent < GAP_TONES) begin
      if ($urandom_range(3, 0) != 0) begin
        drive(sent, 10000 + sent);
        sent++;
      end else begin
        idle();
      end
      @(posedge clk);
    end
    idle();
    repeat (SQR_DEPTH + 4) @(posedge clk);
    check_outputs(GAP_TONES, 10000, "gaps", stream_records);

    // reset with tones in flight: the flushed tones never leave
    for (int tone = 0; tone < RESET_TONES; tone++) begin
      drive(tone, 20000 + tone);
      @(posedge clk);
    end
    idle();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    sent_cycle.delete();
    for (int tone = 0; tone < AFTER_RESET_TONES; tone++) begin
      drive(tone, 30000 + tone);
      @(posedge clk);
    end
    idle();
    repeat (SQR_DEPTH + 4) @(posedge clk);
    check_outputs(AFTER_RESET_TONES, 30000, "reset", stream_records);

    // full refresh
    for (int tone = 0; tone < REFRESH_TONES; tone++) begin
      drive(tone % tones, REFRESH_TAG + tone);
      @(posedge clk);
    end
    idle();
    repeat (SPEC_SQR_DEPTH + 4) @(posedge clk);
    check_refresh();

    $display("r error: worst %0.1f dB, mean %0.1f dB over %0d tones; qh error worst %0.1f dB; %0d near-tie orders",
             worst_r_db, sum_r_db / accuracy_count, accuracy_count, worst_qh_db, tie_mismatch);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "sqr test failed");
    $finish;
  end

endmodule
