module tb;
  import hsd_pkg::*;
  import tb_util_pkg::*;

  localparam realtime HALF_PERIOD = 0.938ns;
  localparam int RESET_CYCLES = 8;
  localparam int PROGRESS_LIMIT = 60000;

  logic clk;

  initial begin
    clk = 0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  `include "tb_top_dut.svh"

  assign pprot = 3'b000;

  typedef struct {
    logic [AP_TDATA_W-1:0] tdata;
    logic [AP_TKEEP_W-1:0] tkeep;
    logic [AP_TUSER_W-1:0] tuser;
    logic tlast;
  } ap_beat_t;

  int passed;
  int failed;
  int captured;
  int ap_taken;
  ap_beat_t ap_pending[$];
  int capture_fd;
  longint unsigned cycle;
  longint unsigned last_progress;
  latency_meter meter;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("[%0t] FAIL %s", $time, what);
    end
  endfunction

  // output capture, one line per accepted llr beat in the format of llr_expected.hex without the mask
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && llr_tvalid && llr_tready) begin
      $fwrite(capture_fd, "%h %h %h %h\n", llr_tdata, llr_tkeep, llr_tuser, llr_tlast);
      captured <= captured + 1;
    end
    if (rst_n && ap_tvalid && ap_tready) ap_taken <= ap_taken + 1;
    if (rst_n && ((ch_tvalid && ch_tready) || (data_tvalid && data_tready) || (ap_tvalid && ap_tready) ||
                  (llr_tvalid && llr_tready) || (psel && penable && pready)))
      last_progress <= cycle;
  end

  // a priori source, beside the command list, so that the data beats can join the beats queued ahead of them
  initial begin
    ap_beat_t beat;
    forever begin
      while (ap_pending.size() == 0) @(posedge clk);
      beat = ap_pending.pop_front();
      ap_tvalid <= 1;
      ap_tdata  <= beat.tdata;
      ap_tkeep  <= beat.tkeep;
      ap_tuser  <= beat.tuser;
      ap_tlast  <= beat.tlast;
      @(posedge clk);
      while (!ap_tready) @(posedge clk);
      if (ap_pending.size() == 0) ap_tvalid <= 0;
    end
  end

  // every tone against the model's latency
  always @(posedge clk) begin
    if (!rst_n) begin
      meter.clear();
    end else begin
      meter.sample(cycle, data_tvalid && data_tready, data_tuser[DU_START], data_tlast, {
                   data_tuser[DU_MARK] && data_tuser[DU_PPDU],
                   data_tuser[DU_PPDU_NUM+:PPDU_NUM_W],
                   data_tuser[DU_SYMBOL+:SYMCNT_W]
                   }, ap_tvalid && ap_tready, llr_tvalid, llr_tready, "accuracy", captured);
      foreach (meter.results[index]) check(meter.results[index].ok, meter.results[index].what);
      meter.results.delete();
    end
  end

  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > longint'(PROGRESS_LIMIT)) begin
      check(0, $sformatf("no transfer on any port for %0d cycles, %0d llr beats captured", PROGRESS_LIMIT, captured));
      finish_run();
    end
  end

  task automatic finish_run();
    $fclose(capture_fd);
    $display("%0d llr beats captured, %0d a priori beats taken", captured, ap_taken);
    $display("latency %0d cycles on %0d tones (measured %0d to %0d), %0d symbols at full rate", meter.latency,
             meter.tones_measured, meter.latency_min, meter.latency_max, meter.symbols_timed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "accuracy run failed");
    $finish;
  endtask

  // a port is released only when the next command is for another port, because two nonblocking writes of one
  // signal in one time step are not ordered alike by every simulator
  task automatic release_ports(input string command);
    if (command != "write" && command != "read") begin
      psel <= 0;
      penable <= 0;
    end
    if (command != "channel") ch_tvalid <= 0;
    if (command != "data") data_tvalid <= 0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] value,
                           input logic [APB_DATA_W/8-1:0] strobe, input logic expect_slverr);
    psel <= 1;
    penable <= 0;
    pwrite <= 1;
    paddr <= address;
    pwdata <= value;
    pstrb <= strobe;
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    check(pslverr === expect_slverr, $sformatf("apb write 0x%03h: pslverr %b, want %b", address, pslverr, expect_slverr
          ));
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] expect_rdata,
                          input logic [APB_DATA_W-1:0] mask, input logic expect_slverr);
    psel <= 1;
    penable <= 0;
    pwrite <= 0;
    paddr <= address;
    pstrb <= '0;
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    check(pslverr === expect_slverr, $sformatf("apb read 0x%03h: pslverr %b, want %b", address, pslverr, expect_slverr
          ));
    check((prdata & mask) === (expect_rdata & mask), $sformatf(
          "apb read 0x%03h: 0x%08h, want 0x%08h under mask 0x%08h", address, prdata, expect_rdata, mask));
  endtask

  task automatic send_channel(input int fd, input int count, inout int line_number);
    string line;
    int tuser, tlast;
    logic [CH_TDATA_W-1:0] tdata;
    for (int n = 0; n < count; n++) begin
      line_number++;
      if ($fgets(line, fd) <= 0 || $sscanf(line, "%h %h %h", tuser, tlast, tdata) != 3) begin
        check(0, $sformatf("ch_beats.hex:%0d: missing or unparsed", line_number));
        finish_run();
      end
      ch_tvalid <= 1;
      ch_tuser  <= tuser[CH_TUSER_W-1:0];
      ch_tlast  <= tlast[0];
      ch_tdata  <= tdata;
      @(posedge clk);
      while (!ch_tready) @(posedge clk);
    end
  endtask

  task automatic send_data(input int fd, input int count, inout int line_number);
    string line;
    logic [DATA_TUSER_W-1:0] tuser;
    int tlast;
    logic [DATA_TDATA_W-1:0] tdata;
    for (int n = 0; n < count; n++) begin
      line_number++;
      if ($fgets(line, fd) <= 0 || $sscanf(line, "%h %h %h", tuser, tlast, tdata) != 3) begin
        check(0, $sformatf("data_beats.hex:%0d: missing or unparsed", line_number));
        finish_run();
      end
      data_tvalid <= 1;
      data_tuser  <= tuser;
      data_tlast  <= tlast[0];
      data_tdata  <= tdata;
      @(posedge clk);
      while (!data_tready) @(posedge clk);
    end
  endtask

  // TUSER and TLAST are taken from the model's file as they are, and a value wider than the port fails
  task automatic queue_apriori(input int fd, input int count, inout int line_number);
    string line;
    logic [AP_TUSER_W+31:0] tuser;
    logic [31:0] tlast;
    ap_beat_t beat;
    for (int n = 0; n < count; n++) begin
      line_number++;
      if ($fgets(line, fd) <= 0 || $sscanf(line, "%h %h %h %h", tuser, tlast, beat.tkeep, beat.tdata) != 4) begin
        check(0, $sformatf("ap_beats.hex:%0d: missing or unparsed", line_number));
        finish_run();
      end
      if ((tuser >> AP_TUSER_W) != 0 || tlast > 1) begin
        check(0, $sformatf("ap_beats.hex:%0d: TUSER %0h or TLAST %0h wider than the port", line_number, tuser, tlast));
        finish_run();
      end
      beat.tuser = tuser[AP_TUSER_W-1:0];
      beat.tlast = tlast[0];
      ap_pending.push_back(beat);
    end
  endtask

  function automatic int open_file(input string path, input string mode);
    int fd;
    fd = $fopen(path, mode);
    if (fd == 0) begin
      $display("cannot open %s", path);
      $fatal(1, "accuracy run failed");
    end
    return fd;
  endfunction

  function automatic int count_lines(input string path);
    int fd, lines;
    string line;
    fd = open_file(path, "r");
    lines = 0;
    while ($fgets(line, fd) > 0) if (line.len() > 1) lines++;
    $fclose(fd);
    return lines;
  endfunction

  // the model's command list is replayed strictly in order, each command finishing before the next starts
  initial begin
    string vecdir, out, line, command;
    int commands_fd, ch_fd, data_fd, ap_fd;
    int ch_line, data_line, ap_line, command_line, expected;
    int count, strobe, slverr, gap, wait_for;
    logic [31:0] address, value, mask;
    bit ended;
    value_list_t latency;

    meter = new(N_TONE);
    if (!$value$plusargs("vecdir=%s", vecdir)) $fatal(1, "+vecdir=DIR is required");
    if (!$value$plusargs("out=%s", out)) out = {vecdir, "/llr_rtl.hex"};
    commands_fd = open_file({vecdir, "/apb.txt"}, "r");
    ch_fd = open_file({vecdir, "/ch_beats.hex"}, "r");
    data_fd = open_file({vecdir, "/data_beats.hex"}, "r");
    ap_fd = open_file({vecdir, "/ap_beats.hex"}, "r");
    capture_fd = open_file(out, "w");
    expected = count_lines({vecdir, "/llr_expected.hex"});
    latency = read_values({vecdir, "/latency.txt"});
    if (latency.size() != 1) $fatal(1, "latency.txt holds %0d values, want 1", latency.size());
    meter.latency = latency[0];

    passed = 0;
    failed = 0;
    captured = 0;
    ap_taken = 0;
    cycle = 0;
    last_progress = 0;
    rst_n = 0;
    ch_tvalid = 0;
    data_tvalid = 0;
    llr_tready = 1;
    psel = 0;
    penable = 0;
    pwrite = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    ch_line = 0;
    data_line = 0;
    ap_line = 0;
    command_line = 0;
    ended = 0;
    while (!ended && $fgets(
        line, commands_fd
    ) > 0) begin
      command_line++;
      if ($sscanf(line, "%s", command) != 1) continue;
      release_ports(command);
      case (command)
        "write": begin
          if ($sscanf(line, "%s %h %h %h %d", command, address, value, strobe, slverr) != 5) begin
            check(0, $sformatf("apb.txt:%0d: unparsed", command_line));
            finish_run();
          end
          apb_write(address[APB_ADDR_W-1:0], value, strobe[APB_DATA_W/8-1:0], slverr[0]);
        end
        "read": begin
          if ($sscanf(line, "%s %h %h %h %d", command, address, value, mask, slverr) != 5) begin
            check(0, $sformatf("apb.txt:%0d: unparsed", command_line));
            finish_run();
          end
          apb_read(address[APB_ADDR_W-1:0], value, mask, slverr[0]);
        end
        "channel": begin
          void'($sscanf(line, "%s %d", command, count));
          send_channel(ch_fd, count, ch_line);
        end
        "data": begin
          void'($sscanf(line, "%s %d", command, count));
          send_data(data_fd, count, data_line);
        end
        // the beats are queued for the a priori source, which presents them as soon as the port takes them; the
        // commands before are done by then, so a command that waits for them is replayed alike
        "apriori": begin
          if ($sscanf(line, "%s %d %d %d", command, count, gap, wait_for) != 4 || gap != 0 || wait_for > 1) begin
            check(0, $sformatf("apb.txt:%0d: only an a priori command without gap is replayed", command_line));
            finish_run();
          end
          queue_apriori(ap_fd, count, ap_line);
        end
        // the accuracy runs drain once, after the last symbol, so drain waits for every expected beat
        "drain": begin
          while (captured < expected) @(posedge clk);
        end
        "idle": begin
          void'($sscanf(line, "%s %d", command, count));
          repeat (count) @(posedge clk);
        end
        "end": ended = 1;
        default: begin
          check(0, $sformatf("apb.txt:%0d: command %s is not replayed by this testbench", command_line, command));
          finish_run();
        end
      endcase
    end
    check(ended, "apb.txt has no end command");
    check($fgets(line, ch_fd) <= 0, $sformatf("ch_beats.hex holds beats past line %0d that no command sends", ch_line));
    check($fgets(line, data_fd) <= 0, $sformatf(
          "data_beats.hex holds beats past line %0d that no command sends", data_line));
    check($fgets(line, ap_fd) <= 0, $sformatf("ap_beats.hex holds beats past line %0d that no command sends", ap_line));

    // any beat past the expected count is caught here and by the comparison afterwards
    repeat (2 * LATENCY_MAX + 64) @(posedge clk);
    check(captured == expected, $sformatf("%0d llr beats captured, the model emits %0d", captured, expected));
    check(ap_taken == ap_line && ap_pending.size() == 0, $sformatf(
          "%0d of %0d a priori beats taken, %0d never presented", ap_taken, ap_line, ap_pending.size()));
    check(meter.tones_measured == captured && captured > 0, $sformatf(
          "latency measured on %0d tones of %0d llr beats", meter.tones_measured, captured));
    finish_run();
  end

endmodule
