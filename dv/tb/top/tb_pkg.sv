package tb_pkg;
  import hsd_pkg::*;

  // register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_LATENCY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_GAIN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CLIP = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_DEADLINE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_APRIORI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_COUNT = 12'h140;
  localparam logic [APB_ADDR_W-1:0] RU_WINDOW = 12'h800;
  localparam int N_COUNTERS = 10;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4853_4401;
  localparam logic [APB_DATA_W-1:0] GAIN_RESET = 32'h0000_0400;
  localparam logic [APB_DATA_W-1:0] CLIP_RESET = 32'h0000_007F;
  localparam logic [APB_DATA_W-1:0] APRIORI_BITS = 32'h7FFF_0F01;
  localparam logic [APB_DATA_W-1:0] STATUS_FLUSHING = 32'h0000_0800;
  localparam logic [APB_DATA_W-1:0] IRQ_BITS = 32'h0000_007F;

  typedef enum int {
    REGION_REGISTER,
    REGION_COUNTER,
    REGION_RU_WINDOW,
    REGION_UNMAPPED
  } apb_region_e;

  function automatic apb_region_e apb_region(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] word;
    word = {address[APB_ADDR_W-1:2], 2'b00};
    if (word >= RU_WINDOW) return REGION_RU_WINDOW;
    if (word >= REG_COUNT && word <= REG_COUNT + APB_ADDR_W'(4 * (N_COUNTERS - 1))) return REGION_COUNTER;
    if (word >= REG_LAST_COUNT && word <= REG_LAST_COUNT + APB_ADDR_W'(4 * (N_COUNTERS - 1))) return REGION_COUNTER;
    case (word)
      REG_ID, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LATENCY, REG_GAIN, REG_CLIP, REG_DEADLINE,
          REG_APRIORI:
      return REGION_REGISTER;
      default: return REGION_UNMAPPED;
    endcase
  endfunction

  // tally
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned messages_left = 40;

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void fail(input string what);
    checks_failed++;
    if (messages_left > 0) begin
      messages_left--;
      $display("[%0t] FAIL %s", $time, what);
      if (messages_left == 0) $display("[%0t] further failure messages suppressed", $time);
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) pass();
    else fail(what);
  endfunction

  // stimulus timing: wait for the counts of other ports, then the idle cycles, then meet the items of
  // other ports that carry the same nonzero sync id
  typedef struct {
    int gap;
    int after_ch;
    int after_data;
    int after_apb;
    int after_llr;
    int sync;
    int after_ap;
  } timing_t;

  typedef struct {
    timing_t timing;
    logic [CH_TDATA_W-1:0] tdata;
    logic [CH_TUSER_W-1:0] tuser;
    logic tlast;
  } ch_item_t;

  typedef struct {
    timing_t timing;
    logic [DATA_TDATA_W-1:0] tdata;
    logic [DATA_TUSER_W-1:0] tuser;
    logic tlast;
  } data_item_t;

  typedef struct {
    timing_t timing;
    logic [AP_TDATA_W-1:0] tdata;
    logic [AP_TKEEP_W-1:0] tkeep;
    logic [AP_TUSER_W-1:0] tuser;
    logic tlast;
  } ap_item_t;

  typedef enum byte {
    APB_WRITE = "W",
    APB_READ  = "R",
    APB_IRQ   = "I"
  } apb_op_e;

  typedef struct {
    timing_t timing;
    apb_op_e op;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strobe;
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] mask;
    logic slverr;
    bit timing_owned;
  } apb_item_t;

  // tuser_mask holds the tag bits that the model predicts
  typedef struct {
    logic [LLR_TDATA_W-1:0] tdata;
    logic [LLR_TKEEP_W-1:0] tkeep;
    logic [LLR_TUSER_W-1:0] tuser;
    logic [LLR_TUSER_W-1:0] tuser_mask;
    logic tlast;
  } llr_item_t;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_SINGLE,
    READY_LONG,
    READY_BOUNDARY,
    READY_STRETCH
  } ready_mode_e;

  // one line of run.cfg
  typedef struct {
    string scenario;
    string directory;
    ready_mode_e ready;
    int data_gap;
    int ch_gap;
    int cut;
    bit overlap;
    bit regcheck;
    bit hard;
    bit throughput;
    string needs;
    bit missing;
  } phase_t;

  function automatic bit parse_ready(input string word, output ready_mode_e mode);
    parse_ready = 1;
    case (word)
      "always": mode = READY_ALWAYS;
      "random": mode = READY_RANDOM;
      "single": mode = READY_SINGLE;
      "long": mode = READY_LONG;
      "boundary": mode = READY_BOUNDARY;
      "stretch": mode = READY_STRETCH;
      default: begin
        mode = READY_ALWAYS;
        parse_ready = 0;
      end
    endcase
  endfunction

  function automatic bit blank_line(input string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1;
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != "\r") return 0;
    end
    return 1;
  endfunction

  // every stimulus line starts with the seven timing fields
  function automatic int timing_fields(input string line, output timing_t timing);
    return $sscanf(
        line,
        "%d %d %d %d %d %d %d",
        timing.gap,
        timing.after_ch,
        timing.after_data,
        timing.after_apb,
        timing.after_llr,
        timing.sync,
        timing.after_ap
    );
  endfunction

  // drop the first n whitespace-separated words
  function automatic string skip_words(input string line, input int n);
    int i;
    i = 0;
    for (int word = 0; word < n; word++) begin
      while (i < line.len() && (line[i] == " " || line[i] == "\t")) i++;
      while (i < line.len() && line[i] != " " && line[i] != "\t") i++;
    end
    return line.substr(i, line.len() - 1);
  endfunction

  // the lines of a vector file that hold an item, with their line numbers
  function automatic bit read_lines(input string path, ref string lines[$], ref int numbers[$]);
    int fd, line_number;
    string line;
    lines.delete();
    numbers.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (blank_line(line)) continue;
      lines.push_back(line);
      numbers.push_back(line_number);
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic bit unparsed(input string path, input int line_number);
    fail($sformatf("%s:%0d: cannot parse", path, line_number));
    return 0;
  endfunction

  function automatic bit read_ch(input string path, ref ch_item_t items[$]);
    string lines[$];
    int numbers[$];
    int fields;
    ch_item_t item;
    logic [CH_TDATA_W-1:0] tdata;
    int tuser, tlast;
    items.delete();
    if (!read_lines(path, lines, numbers)) return 0;
    foreach (lines[index]) begin
      fields = timing_fields(lines[index], item.timing);
      fields += $sscanf(skip_words(lines[index], 7), "%d %d %h", tuser, tlast, tdata);
      if (fields != 10) return unparsed(path, numbers[index]);
      item.tuser = tuser[CH_TUSER_W-1:0];
      item.tlast = tlast[0];
      item.tdata = tdata;
      items.push_back(item);
    end
    return 1;
  endfunction

  function automatic bit read_data(input string path, ref data_item_t items[$]);
    string lines[$];
    int numbers[$];
    int fields;
    data_item_t item;
    logic [DATA_TDATA_W-1:0] tdata;
    logic [DATA_TUSER_W-1:0] tuser;
    int tlast;
    items.delete();
    if (!read_lines(path, lines, numbers)) return 0;
    foreach (lines[index]) begin
      fields = timing_fields(lines[index], item.timing);
      fields += $sscanf(skip_words(lines[index], 7), "%h %d %h", tuser, tlast, tdata);
      if (fields != 10) return unparsed(path, numbers[index]);
      item.tuser = tuser;
      item.tlast = tlast[0];
      item.tdata = tdata;
      items.push_back(item);
    end
    return 1;
  endfunction

  function automatic bit read_ap(input string path, ref ap_item_t items[$]);
    string lines[$];
    int numbers[$];
    int fields;
    ap_item_t item;
    logic [AP_TDATA_W-1:0] tdata;
    logic [AP_TKEEP_W-1:0] tkeep;
    logic [AP_TUSER_W-1:0] tuser;
    int tlast;
    items.delete();
    if (!read_lines(path, lines, numbers)) return 0;
    foreach (lines[index]) begin
      fields = timing_fields(lines[index], item.timing);
      fields += $sscanf(skip_words(lines[index], 7), "%h %d %h %h", tuser, tlast, tkeep, tdata);
      if (fields != 11) return unparsed(path, numbers[index]);
      item.tuser = tuser;
      item.tlast = tlast[0];
      item.tkeep = tkeep;
      item.tdata = tdata;
      items.push_back(item);
    end
    return 1;
  endfunction

  function automatic bit read_apb(input string path, ref apb_item_t items[$]);
    string lines[$];
    int numbers[$];
    int fields;
    string op;
    apb_item_t item;
    logic [31:0] address, wdata, strobe, rdata, mask;
    int slverr, owned;
    items.delete();
    if (!read_lines(path, lines, numbers)) return 0;
    foreach (lines[index]) begin
      fields = timing_fields(lines[index], item.timing);
      fields += $sscanf(
          skip_words(lines[index], 7), "%s %h %h %h %h %h %d %d", op, address, wdata, strobe, rdata, mask, slverr, owned
      );
      if (fields != 15 || !(op == "W" || op == "R" || op == "I")) return unparsed(path, numbers[index]);
      item.op = apb_op_e'(op[0]);
      item.address = address[APB_ADDR_W-1:0];
      item.wdata = wdata;
      item.strobe = strobe[APB_DATA_W/8-1:0];
      item.rdata = rdata;
      item.mask = mask;
      item.slverr = slverr[0];
      item.timing_owned = owned[0];
      items.push_back(item);
    end
    return 1;
  endfunction

  function automatic bit read_llr(input string path, ref llr_item_t items[$]);
    string lines[$];
    int numbers[$];
    llr_item_t item;
    logic [LLR_TDATA_W-1:0] tdata;
    logic [LLR_TKEEP_W-1:0] tkeep;
    logic [LLR_TUSER_W-1:0] tuser, tuser_mask;
    int tlast;
    items.delete();
    if (!read_lines(path, lines, numbers)) return 0;
    foreach (lines[index]) begin
      if ($sscanf(lines[index], "%h %h %h %d %h", tdata, tkeep, tuser, tlast, tuser_mask) != 5)
        return unparsed(path, numbers[index]);
      item.tuser = tuser;
      item.tuser_mask = tuser_mask;
      item.tlast = tlast[0];
      item.tkeep = tkeep;
      item.tdata = tdata;
      items.push_back(item);
    end
    return 1;
  endfunction

  // transmitted label bits, one line per llr beat, bit 12t + j for llr j of lane t; a line "-" marks a
  // beat without a known decision and is kept as unknown
  function automatic bit read_sent(input string path, ref logic [LLR_TKEEP_W-1:0] items[$]);
    string lines[$];
    int numbers[$];
    logic [LLR_TKEEP_W-1:0] bits;
    items.delete();
    if (!read_lines(path, lines, numbers)) return 0;
    foreach (lines[index]) begin
      if (lines[index][0] == "-") begin
        items.push_back('x);
        continue;
      end
      if ($sscanf(lines[index], "%h", bits) != 1) return unparsed(path, numbers[index]);
      items.push_back(bits);
    end
    return 1;
  endfunction

  function automatic bit read_phases(input string path, ref phase_t phases[$]);
    string lines[$];
    int numbers[$];
    int fields;
    string scenario, directory, ready, needs;
    int data_gap, ch_gap, cut, overlap, regcheck, hard, throughput;
    phase_t phase;
    phases.delete();
    if (!read_lines(path, lines, numbers)) return 0;
    foreach (lines[index]) begin
      fields = $sscanf(
          lines[index],
          "%s %s %s %d %d %d %d %d %d %d %s",
          scenario,
          directory,
          ready,
          data_gap,
          ch_gap,
          cut,
          overlap,
          regcheck,
          hard,
          throughput,
          needs
      );
      phase.scenario = scenario;
      phase.directory = directory;
      phase.missing = (directory == "-");
      if (fields != 11 || !parse_ready(ready, phase.ready)) return unparsed(path, numbers[index]);
      phase.data_gap = data_gap;
      phase.ch_gap = ch_gap;
      phase.cut = cut;
      phase.overlap = overlap[0];
      phase.regcheck = regcheck[0];
      phase.hard = hard[0];
      phase.throughput = throughput[0];
      phase.needs = needs;
      phases.push_back(phase);
    end
    return 1;
  endfunction

  // a word of a comma-separated list
  function automatic bit has_word(input string list, input string word);
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (list.substr(start, i - 1) == word) return 1;
        start = i + 1;
      end
    end
    return 0;
  endfunction

  // llr tuser fields
  function automatic int tuser_tone(input logic [LLR_TUSER_W-1:0] tuser);
    return int'(tuser[LU_TONE+:TONE_W]);
  endfunction

  function automatic int tuser_symbol(input logic [LLR_TUSER_W-1:0] tuser);
    return int'(tuser[LU_SYMBOL+:SYMCNT_W]);
  endfunction

  // a priori tuser tag
  typedef struct packed {
    logic [PPDU_NUM_W-1:0] ppdu;
    logic [SYMCNT_W-1:0]   symbol;
    logic [TONE_W-1:0]     tone;
  } ap_tag_t;

  function automatic ap_tag_t ap_tag(input logic [AP_TUSER_W-1:0] tuser);
    ap_tag_t tag;
    tag.ppdu   = tuser[AU_PPDU+:PPDU_NUM_W];
    tag.symbol = tuser[AU_SYMBOL+:SYMCNT_W];
    tag.tone   = tuser[AU_TONE+:TONE_W];
    return tag;
  endfunction

  // -1, 0 or 1 as tag a is below, equal to or above tag b, with ppdu numbers 1 to 7 above another later
  function automatic int ap_tag_order(input ap_tag_t a, input ap_tag_t b);
    logic [PPDU_NUM_W-1:0] distance;
    distance = a.ppdu - b.ppdu;
    if (distance != '0) return distance < PPDU_NUM_W'(1 << (PPDU_NUM_W - 1)) ? 1 : -1;
    if ({a.symbol, a.tone} == {b.symbol, b.tone}) return 0;
    return {a.symbol, a.tone} > {b.symbol, b.tone} ? 1 : -1;
  endfunction

  // Input cycles with a priori information. The model names for every data beat the a priori beat that decides
  // it (ap_waits.txt, numbered as the port takes them) and the beats that time out (ap_timeouts.txt). A tone's
  // input cycle is the later of its data beat and that beat, or for a time-out the cycle of the time-out, which
  // ends limit cycles after the tone became the head of the data slice.
  class apriori_latency_meter extends tb_util_pkg::latency_meter;
    int sources[$];
    int timeout_limit[int];
    ap_tag_t ap_tags[$];
    bit ap_lasts[$];
    int unsigned timeouts_measured;
    string label;

    function new(int symbol_tones);
      super.new(symbol_tones);
      timeouts_measured = 0;
      label = "";
    endfunction

    function void clear();
      super.clear();
      ap_tags.delete();
      ap_lasts.delete();
    endfunction

    function void take_apriori(input logic [AP_TUSER_W-1:0] tuser, input logic tlast);
      ap_tags.push_back(ap_tag(tuser));
      ap_lasts.push_back(tlast);
    endfunction

    function ap_tag_t data_tag(input tb_util_pkg::tone_timing_t record);
      ap_tag_t tag;
      tag.ppdu   = PPDU_NUM_W'(record.fields >> SYMCNT_W);
      tag.symbol = SYMCNT_W'(record.fields);
      tag.tone   = TONE_W'(record.tone);
      return tag;
    endfunction

    function int source_of(input tb_util_pkg::tone_timing_t record);
      return record.beat < sources.size() ? sources[record.beat] : -1;
    endfunction

    virtual function void input_cycle(input tb_util_pkg::tone_timing_t record, input longint unsigned head,
                                      output longint unsigned from, output bit known);
      int source;
      from   = record.accepted;
      known  = 1;
      source = source_of(record);
      if (timeout_limit.exists(record.beat)) from = head + longint'(timeout_limit[record.beat]) - 1;
      else if (source >= 0) begin
        known = source < side_cycles.size();
        if (known && side_cycles[source] > from) from = side_cycles[source];
      end
    endfunction

    // a time-out at the end of the cycle after the last sample
    function bit time_out_next(input longint unsigned cycle);
      tb_util_pkg::tone_timing_t record;
      if (next_leave >= in_flight.size()) return 0;
      record = in_flight[next_leave];
      if (!timeout_limit.exists(record.beat) || record.accepted > cycle) return 0;
      return head_from(record) + longint'(timeout_limit[record.beat]) - 1 == cycle + 1;
    endfunction

    // the beat that decides a tone is its own, one above its tag, or the tlast beat of its ppdu below it
    virtual function void left(input tb_util_pkg::tone_timing_t record);
      int source;
      ap_tag_t tag;
      if (timeout_limit.exists(record.beat)) timeouts_measured++;
      source = source_of(record);
      if (source < 0 || source >= ap_tags.size()) return;
      tag = data_tag(record);
      if (ap_tag_order(ap_tags[source], tag) >= 0) return;
      if (!ap_lasts[source] || ap_tags[source].ppdu != tag.ppdu)
        note(0, $sformatf(
             "%s: data beat %0d (ppdu %0d symbol %0d tone %0d) is decided by a priori beat %0d (ppdu %0d symbol %0d tone %0d, tlast %b) by the model, which no pairing rule gives",
             label,
             record.beat,
             tag.ppdu,
             tag.symbol,
             tag.tone,
             source,
             ap_tags[source].ppdu,
             ap_tags[source].symbol,
             ap_tags[source].tone,
             ap_lasts[source]
             ));
    endfunction
  endclass

  function automatic string describe_beat(input llr_item_t beat);
    return $sformatf(
        "tone %0d symbol %0d lanes %b ru %0d ppdu %b no_channel %b tlast %b tkeep %h",
        tuser_tone(
            beat.tuser
        ),
        tuser_symbol(
            beat.tuser
        ),
        beat.tuser[LU_LANE_VALID+:N_STREAM],
        beat.tuser[LU_RU_IDX+:RU_IDX_W],
        beat.tuser[LU_PPDU],
        beat.tuser[LU_NO_CHANNEL],
        beat.tlast,
        beat.tkeep
    );
  endfunction

endpackage
