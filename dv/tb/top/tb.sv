module tb;
  import hsd_pkg::*;
  import tb_pkg::*;

  localparam realtime HALF_PERIOD = 0.938ns;
  localparam int RESET_CYCLES = 8;
  localparam int PROGRESS_LIMIT = 60000;

  // clock, with the cycle count advanced just before each rising edge
  logic clk;
  longint unsigned cycle;

  initial begin
    clk   = 0;
    cycle = 0;
    forever begin
      #(HALF_PERIOD);
      cycle++;
      clk = 1;
      #(HALF_PERIOD);
      clk = 0;
    end
  end

  // readiness rules of the phase
  bit registered;

  `include "tb_dut.svh"

  // bus master and checkers
  logic ap_enable_term;
  logic time_out_end;
  logic head_waits;
  logic start_left;
  logic ppdu_left;
  logic [PPDU_NUM_W-1:0] current_ppdu;

  tb_apb_master apb (
      .clk(clk),
      .cycle(cycle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_scoreboard scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_n(rst_n),
      .data_tvalid(data_tvalid),
      .data_tready(data_tready),
      .data_tuser(data_tuser),
      .data_tlast(data_tlast),
      .ap_tvalid(ap_tvalid),
      .ap_tready(ap_tready),
      .ap_tuser(ap_tuser),
      .ap_tlast(ap_tlast),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tkeep(llr_tkeep),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .time_out_end(time_out_end),
      .head_waits(head_waits),
      .start_left(start_left),
      .ppdu_left(ppdu_left),
      .current_ppdu(current_ppdu)
  );

  tb_port_checks port_checks (
      .clk(clk),
      .rst_n(rst_n),
      .registered(registered),
      .ch_tvalid(ch_tvalid),
      .ch_tready(ch_tready),
      .data_tvalid(data_tvalid),
      .data_tready(data_tready),
      .data_tuser(data_tuser),
      .ap_tvalid(ap_tvalid),
      .ap_tready(ap_tready),
      .ap_tdata(ap_tdata),
      .ap_tkeep(ap_tkeep),
      .ap_tuser(ap_tuser),
      .ap_tlast(ap_tlast),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tkeep(llr_tkeep),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .time_out_end(time_out_end),
      .head_waits(head_waits),
      .ppdu_left(ppdu_left),
      .current_ppdu(current_ppdu),
      .ap_enable_term(ap_enable_term)
  );

  tb_deadline deadline_check (
      .clk(clk),
      .cycle(cycle),
      .rst_n(rst_n),
      .start_left(start_left),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .irq(irq)
  );

  tb_wait wait_check (
      .clk(clk),
      .cycle(cycle),
      .rst_n(rst_n),
      .ch_tvalid(ch_tvalid),
      .ch_tready(ch_tready),
      .data_tvalid(data_tvalid),
      .data_tready(data_tready),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .head_waits(head_waits)
  );

  tb_cover cover_points (
      .clk(clk),
      .rst_n(rst_n),
      .ch_tvalid(ch_tvalid),
      .ch_tready(ch_tready),
      .ch_tuser(ch_tuser),
      .data_tvalid(data_tvalid),
      .data_tready(data_tready),
      .data_tuser(data_tuser),
      .data_tlast(data_tlast),
      .ap_tvalid(ap_tvalid),
      .ap_tready(ap_tready),
      .ap_tuser(ap_tuser),
      .ap_tlast(ap_tlast),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tkeep(llr_tkeep),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ap_enable_term(ap_enable_term)
  );

  // handshake counts, updated after each edge so every waiting process sees the same values
  int ch_count;
  int ch_settled;
  int data_count;
  int ap_count;
  int apb_count;
  int llr_count;
  longint unsigned last_progress;

  // full-rate window: from the first presented data beat to the last accepted one
  bit data_window;
  int unsigned data_not_ready;
  int unsigned late_starts;
  longint unsigned last_llr_accept;

  always @(posedge clk) begin
    if (rst_n && !phase_over) begin
      if (data_tvalid) data_window <= 1;
      if (data_tvalid && data_tready && data_count + 1 >= data_items.size()) data_window <= 0;
      if ((data_window || data_tvalid) && !data_tready) data_not_ready <= data_not_ready + 1;
      if (llr_tvalid && llr_tready) last_llr_accept <= cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ch_tvalid && ch_tready) ch_count <= ch_count + 1;
    ch_settled <= ch_count;
    if (rst_n && data_tvalid && data_tready) data_count <= data_count + 1;
    if (rst_n && ap_tvalid && ap_tready) ap_count <= ap_count + 1;
    if (rst_n && llr_tvalid && llr_tready) llr_count <= llr_count + 1;
    if (rst_n && ((ch_tvalid && ch_tready) || (data_tvalid && data_tready) || (ap_tvalid && ap_tready) ||
                  (llr_tvalid && llr_tready) || (psel && penable && pready)))
      last_progress <= cycle;
  end

  // phase state
  phase_t phase;
  int phase_index;
  int seed;
  ch_item_t ch_items[$];
  data_item_t data_items[$];
  ap_item_t ap_items[$];
  apb_item_t apb_items[$];
  bit abort;
  bit ch_done;
  bit data_done;
  bit ap_done;
  bit apb_done;
  bit phase_over;
  bit cut_done;
  longint unsigned release_cycle;
  longint unsigned first_ch_accept;
  longint unsigned first_data_accept;
  longint unsigned first_ap_presented;
  int sync_parties[int];
  int sync_arrived[int];
  longint unsigned sync_cycles[int][$];

  int unsigned perturbed;
  int unsigned moved_cycles;
  longint unsigned first_moved;
  string first_moved_what;

  // llr tready
  ready_mode_e ready_mode;
  bit drain;
  int sync_hold;
  bit stall_plan[longint unsigned];
  int boundary_step;
  int stretch_step;

  initial begin
    rst_n = 0;
    ch_tvalid = 0;
    ch_tdata = '0;
    ch_tuser = '0;
    ch_tlast = 0;
    data_tvalid = 0;
    data_tdata = '0;
    data_tuser = '0;
    data_tlast = 0;
    ap_tvalid = 0;
    ap_tdata = '0;
    ap_tkeep = '0;
    ap_tuser = '0;
    ap_tlast = 0;
    llr_tready = 0;
    ch_count = 0;
    ch_settled = 0;
    data_count = 0;
    ap_count = 0;
    apb_count = 0;
    llr_count = 0;
    last_progress = 0;
    ready_mode = READY_ALWAYS;
    registered = 0;
    perturbed = 0;
    moved_cycles = 0;
    first_moved = 0;
    drain = 0;
    sync_hold = 0;
    boundary_step = 0;
    stretch_step = 0;
    abort = 0;
    phase_over = 1;
  end

  // The stream outputs must come from registered state, so every input of the three streams is changed in
  // the middle of each cycle and put back before the edge, and the outputs must not move meanwhile.
  initial begin
    forever begin
      @(negedge clk);
      if (registered && rst_n === 1'b1 && !phase_over) begin
        logic [$bits(`TB_STREAM_INPUTS)-1:0] saved;
        logic [$bits(`TB_STREAM_HANDSHAKES)-1:0] held, moved;
        held = `TB_STREAM_HANDSHAKES;
        saved = `TB_STREAM_INPUTS;
        `TB_STREAM_INPUTS = ~saved;
        #(HALF_PERIOD / 4);
        moved = `TB_STREAM_HANDSHAKES;
        `TB_STREAM_INPUTS = saved;
        perturbed++;
        if (moved !== held) begin
          if (moved_cycles == 0) begin
            first_moved = cycle;
            first_moved_what = $sformatf("%b became %b", held, moved);
          end
          moved_cycles++;
        end
      end
    end
  end

  // one stall per symbol once its tone STRETCH_TONE has left, for these lengths in turn
  localparam int STRETCH_TONE = 1000;
  localparam int STRETCH_SHAPES = 6;
  localparam int STRETCH_LENGTH[STRETCH_SHAPES] = '{199, 200, 201, 0, 1000, 50};

  // stall shapes
  initial begin
    int hold;
    int offset;
    hold = 0;
    if (!$value$plusargs("stall_seed=%d", offset)) offset = 0;
    process::self().srandom(7 + offset);
    forever begin
      @(posedge clk);
      if (sync_hold > 0) sync_hold--;
      if (drain || sync_hold > 0 || ready_mode == READY_ALWAYS) llr_tready <= 1;
      else if (ready_mode == READY_RANDOM) llr_tready <= $urandom_range(99) < 70;
      else if (ready_mode == READY_SINGLE) begin
        if (hold == 0) begin
          llr_tready <= 0;
          hold = $urandom_range(12, 2);
        end else begin
          llr_tready <= 1;
          hold--;
        end
      end else if (ready_mode == READY_LONG) begin
        if (hold > 0) begin
          hold--;
          llr_tready <= hold == 0;
        end else if ($urandom_range(1499) == 0) begin
          hold = $urandom_range(700, 40);
          llr_tready <= 0;
        end else llr_tready <= 1;
      end else if (ready_mode == READY_STRETCH) begin
        if (hold > 0) begin
          hold--;
          llr_tready <= hold == 0;
        end else if (llr_tvalid && llr_tready && llr_tuser[LU_TONE+:TONE_W] == TONE_W'(STRETCH_TONE)) begin
          hold = STRETCH_LENGTH[stretch_step%STRETCH_SHAPES];
          stretch_step++;
          llr_tready <= hold == 0;
        end else llr_tready <= 1;
      end else begin
        llr_tready <= !stall_plan.exists(cycle + 1);
        if (stall_plan.exists(cycle)) stall_plan.delete(cycle);
      end
    end
  end

  // stalls around a marked start beat, planned two cycles ahead so that the stall generator reads the plan
  // after it is written. A marked beat that should follow its neighbours without a gap is planned when
  // the beat two ahead of it is presented, and a wait it still meets only moves the stalls earlier. Any
  // other marked beat waits one cycle and plans for itself.
  localparam int BOUNDARY_SHAPES = 9;
  localparam int BOUNDARY_OFFSET[BOUNDARY_SHAPES] = '{0, 1, 2, 3, 4, 0, 1, 0, -1};
  localparam int BOUNDARY_LENGTH[BOUNDARY_SHAPES] = '{1, 1, 1, 1, 1, 2, 3, 40, 1};

  function automatic void plan_boundary_stall(input longint unsigned marked_cycle, input bit late);
    int shape, offset;
    shape = boundary_step % BOUNDARY_SHAPES;
    boundary_step++;
    offset = BOUNDARY_OFFSET[shape];
    if (late && offset < 0) offset = 0;
    for (int k = 0; k < BOUNDARY_LENGTH[shape]; k++)
    stall_plan[longint'(marked_cycle)+longint'(offset)+longint'(k)] = 1;
  endfunction

  function automatic int random_gap(input int limit);
    if (limit <= 0 || $urandom_range(3) != 0) return 0;
    return $urandom_range(limit, 1);
  endfunction

  // counts include the handshakes of the edge just passed, so a beat can follow the one it waits for
  // without an idle cycle
  // a set is done when its last beat leaves the channel slice, a cycle after its acceptance, so the other
  // ports wait until two cycles after a last beat to keep the model's order of the set count and a ppdu start
  function automatic bit turn_ready(input timing_t timing, input bit channel_side = 0);
    int ch_now, data_now, llr_now, ap_now;
    ch_now = ch_count + int'(rst_n && ch_tvalid && ch_tready);
    if (!channel_side && timing.after_ch > 0 && timing.after_ch <= ch_items.size())
      if (ch_items[timing.after_ch-1].tlast) ch_now = ch_settled;
    data_now = data_count + int'(rst_n && data_tvalid && data_tready);
    llr_now  = llr_count + int'(rst_n && llr_tvalid && llr_tready);
    ap_now   = ap_count + int'(rst_n && ap_tvalid && ap_tready);
    return ch_now >= timing.after_ch && data_now >= timing.after_data && apb_count >= timing.after_apb &&
        llr_now >= timing.after_llr && ap_now >= timing.after_ap;
  endfunction

  // wait for an item's turn; returns right after a clock edge. Items of one sync id meet here, and then
  // present two cycles later (the apb setup phase one cycle later), which leaves the stall generator one
  // cycle to see sync_hold, so no output stall refuses the meeting data beat.
  task automatic await_turn(input timing_t timing, input int extra_gap, input bit channel_side = 0);
    while (!turn_ready(timing, channel_side) && !abort) @(posedge clk);
    repeat (timing.gap + extra_gap) begin
      if (abort) return;
      @(posedge clk);
    end
    if (timing.sync != 0 && !abort) begin
      sync_arrived[timing.sync]++;
      wait (sync_arrived[timing.sync] >= sync_parties[timing.sync] || abort);
      sync_hold = 4;
    end
  endtask

  // a stream item waits for its gap, its meeting or the counts of other ports
  function automatic bit must_wait(input timing_t timing, input int extra_gap, input bit channel_side);
    return timing.gap + extra_gap > 0 || timing.sync != 0 || !turn_ready(timing, channel_side);
  endfunction

  // stream items present two cycles after their meeting
  task automatic await_stream_turn(input timing_t timing, input int extra_gap, input bit channel_side);
    await_turn(timing, extra_gap, channel_side);
    if (timing.sync != 0) repeat (2) @(posedge clk);
  endtask

  // from the edge that presents a stream item to the edge that accepts it; an early first item counts as
  // presented in the first cycle after reset
  localparam int PORT_CH = 0;
  localparam int PORT_DATA = 1;
  localparam int PORT_AP = 2;

  function automatic bit port_ready(input int port);
    case (port)
      PORT_CH:   return ch_tready;
      PORT_DATA: return data_tready;
      default:   return ap_tready;
    endcase
  endfunction

  task automatic await_accept(input int port, input bit early_first, output longint unsigned presented);
    @(posedge clk);
    presented = cycle;
    if (early_first) begin
      while (!rst_n && !abort) @(posedge clk);
      presented = cycle;
    end
    while (!(rst_n && port_ready(port)) && !abort) @(posedge clk);
  endtask

  function automatic void count_sync(input timing_t timing);
    if (timing.sync == 0) return;
    if (!sync_parties.exists(timing.sync)) begin
      sync_parties[timing.sync] = 0;
      sync_arrived[timing.sync] = 0;
    end
    sync_parties[timing.sync]++;
  endfunction

  task automatic drive_ch();
    bit early;
    early = phase.overlap && ch_items.size() > 0 && first_cycle_item(ch_items[0].timing);
    process::self().srandom(seed + 1);
    for (int i = 0; i < ch_items.size() && !abort; i++) begin
      ch_item_t item;
      int extra;
      longint unsigned presented;
      item  = ch_items[i];
      extra = random_gap(phase.ch_gap);
      if (!(early && i == 0) && must_wait(item.timing, extra, 1)) begin
        ch_tvalid <= 0;
        await_stream_turn(item.timing, extra, 1);
      end
      if (abort) break;
      ch_tvalid <= 1;
      ch_tdata  <= item.tdata;
      ch_tuser  <= item.tuser;
      ch_tlast  <= item.tlast;
      await_accept(PORT_CH, early && i == 0, presented);
      if (abort) break;
      if (i == 0) first_ch_accept = cycle;
      if (item.timing.sync != 0) begin
        sync_cycles[item.timing.sync].push_back(presented);
      end
    end
    ch_tvalid <= 0;
    ch_done = 1;
  endtask

  // a first item that waits only for its meeting can be presented in the last reset cycle, and its meeting
  // then counts from the first cycle after reset, the first that can accept it
  function automatic bit first_cycle_item(input timing_t timing);
    return timing.gap == 0 && timing.after_ch == 0 && timing.after_data == 0 && timing.after_apb == 0 &&
        timing.after_llr == 0 && timing.after_ap == 0;
  endfunction

  function automatic bit marked(input data_item_t item);
    return item.tuser[DU_START] && item.tuser[DU_MARK];
  endfunction

  function automatic bit untimed(input timing_t timing);
    return timing.gap == 0 && timing.after_ch == 0 && timing.after_data == 0 && timing.after_apb == 0 &&
        timing.after_llr == 0 && timing.sync == 0 && timing.after_ap == 0;
  endfunction

  task automatic drive_data();
    int planned;
    bit early;
    planned = -1;
    early   = phase.overlap && data_items.size() > 0 && first_cycle_item(data_items[0].timing);
    process::self().srandom(seed + 2);
    for (int i = 0; i < data_items.size() && !abort; i++) begin
      data_item_t item;
      int extra;
      longint unsigned presented;
      item  = data_items[i];
      extra = random_gap(phase.data_gap);
      if (!(early && i == 0) && must_wait(item.timing, extra, 0)) begin
        data_tvalid <= 0;
        await_stream_turn(item.timing, extra, 0);
      end
      if (abort) break;
      if (ready_mode == READY_BOUNDARY) begin
        if (i + 2 < data_items.size() && marked(
                data_items[i+2]
            ) && untimed(
                data_items[i+1].timing
            ) && data_items[i+2].timing.gap == 0 && data_items[i+2].timing.sync == 0) begin
          plan_boundary_stall(cycle + 3, 0);
          planned = i + 2;
        end
        if (marked(item) && planned != i && item.timing.sync == 0) begin
          data_tvalid <= 0;
          plan_boundary_stall(cycle + 2, 1);
          @(posedge clk);
        end
      end
      data_tvalid <= 1;
      data_tdata  <= item.tdata;
      data_tuser  <= item.tuser;
      data_tlast  <= item.tlast;
      await_accept(PORT_DATA, early && i == 0, presented);
      if (abort) break;
      if (i == 0) first_data_accept = cycle;
      if (item.tuser[DU_START] && cycle != presented) late_starts++;
      if (item.timing.sync != 0) sync_cycles[item.timing.sync].push_back(presented);
      if (item.timing.sync > 0) begin
        check(cycle == presented, $sformatf(
              "%s: data beat %0d of sync %0d held %0d cycles by tready",
              phase.scenario,
              i,
              item.timing.sync,
              cycle - presented
              ));
      end
    end
    data_tvalid <= 0;
    data_done = 1;
  endtask

  // a priori beats in order, each held unchanged until it is taken
  task automatic drive_ap();
    bit early;
    early = phase.overlap && ap_items.size() > 0 && first_cycle_item(ap_items[0].timing);
    process::self().srandom(seed + 4);
    for (int i = 0; i < ap_items.size() && !abort; i++) begin
      ap_item_t item;
      int extra;
      longint unsigned presented;
      item  = ap_items[i];
      extra = random_gap(phase.data_gap);
      if (!(early && i == 0) && must_wait(item.timing, extra, 0)) begin
        ap_tvalid <= 0;
        await_stream_turn(item.timing, extra, 0);
      end
      if (abort) break;
      ap_tvalid <= 1;
      ap_tdata  <= item.tdata;
      ap_tkeep  <= item.tkeep;
      ap_tuser  <= item.tuser;
      ap_tlast  <= item.tlast;
      await_accept(PORT_AP, early && i == 0, presented);
      if (i == 0) first_ap_presented = presented;
      if (abort) break;
      if (item.timing.sync != 0) sync_cycles[item.timing.sync].push_back(presented);
    end
    ap_tvalid <= 0;
    ap_done = 1;
  endtask

  // one checked apb transfer; returns the read data
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] wdata,
                            input logic [APB_DATA_W/8-1:0] strobe, input logic expect_slverr,
                            input logic [APB_DATA_W-1:0] expect_rdata, input logic [APB_DATA_W-1:0] mask,
                            input string label, output logic [APB_DATA_W-1:0] rdata, output bit completed,
                            input bit timing_owned = 0);
    logic slverr;
    int wait_states;
    string what;
    what = $sformatf("%s: apb %s 0x%03h (%s)", phase.scenario, write ? "write" : "read", address, label);
    apb.transfer(write, address, wdata, strobe, rdata, slverr, wait_states, completed);
    if (abort) return;
    check(completed, {what, " got no pready"});
    if (!completed) return;

    // deadline bits come from the testbench's own timers, read as held in the setup phase
    if (!write && timing_owned) begin
      logic [APB_DATA_W-1:0] owned;
      owned = deadline_check.read_mask(address);
      mask = mask & ~owned | owned;
      expect_rdata = expect_rdata & ~owned | deadline_check.read_value(address, apb.access_cycle - 1) & owned;
    end
    check(slverr === expect_slverr, $sformatf("%s: pslverr %b, want %b", what, slverr, expect_slverr));
    if (!write && mask != '0)
      check((rdata & mask) === (expect_rdata & mask), $sformatf(
            "%s: read 0x%08h, want 0x%08h under mask 0x%08h", what, rdata, expect_rdata, mask));
    if (!write && !expect_slverr && apb_region(address) == REGION_RU_WINDOW)
      check(wait_states == 1, $sformatf("%s: %0d wait states, want 1", what, wait_states));
    else if (apb_region(address) != REGION_RU_WINDOW)
      check(wait_states == 0, $sformatf("%s: %0d wait states, want 0", what, wait_states));
  endtask

  task automatic read_latency();
    logic [APB_DATA_W-1:0] value;
    bit completed;
    longint unsigned started;
    started = cycle;
    apb_access(0, REG_LATENCY, '0, '0, 0, 32'(LATENCY) | 32'(CHAINS_CODE) << 16, '1, "LATENCY", value, completed);
    if (abort || !completed) return;
    if (phase.overlap)
      check(cycle == release_cycle + 2, $sformatf(
            "%s: apb read started with reset release completed in cycle %0d, want %0d",
            phase.scenario,
            cycle - release_cycle,
            2
            ));
    check(value[15:0] <= LATENCY_MAX, $sformatf("LATENCY register %0d exceeds %0d", value[15:0], LATENCY_MAX));
    if (scoreboard.meter.latency < 0) scoreboard.meter.latency = int'(value[15:0]);
    else
      check(int'(value[15:0]) == scoreboard.meter.latency, $sformatf(
            "LATENCY register read %0d, earlier %0d", value[15:0], scoreboard.meter.latency));
  endtask

  // reset values and field widths, written back to the reset values afterwards
  task automatic check_registers();
    logic [APB_DATA_W-1:0] value;
    bit completed;
    logic [APB_ADDR_W-1:0] unmapped[8] = '{12'h018, 12'h01C, 12'h030, 12'h0FC, 12'h128, 12'h13C, 12'h168, 12'h7FC};
    apb_access(0, REG_ID, '0, '0, 0, ID_VALUE, '1, "ID", value, completed);
    apb_access(0, REG_CTRL, '0, '0, 0, '0, '1, "CTRL", value, completed);
    apb_access(0, REG_STATUS, '0, '0, 0, STATUS_FLUSHING, '1, "STATUS", value, completed);
    apb_access(0, REG_IRQ_STATUS, '0, '0, 0, '0, '1, "IRQ_STATUS", value, completed);
    apb_access(0, REG_IRQ_ENABLE, '0, '0, 0, '0, '1, "IRQ_ENABLE", value, completed);
    apb_access(0, REG_GAIN, '0, '0, 0, GAIN_RESET, '1, "GAIN", value, completed);
    apb_access(0, REG_CLIP, '0, '0, 0, CLIP_RESET, '1, "CLIP", value, completed);
    apb_access(0, REG_DEADLINE, '0, '0, 0, '0, '1, "DEADLINE", value, completed);
    apb_access(0, REG_APRIORI, '0, '0, 0, '0, '1, "APRIORI", value, completed);
    for (int k = 0; k < N_COUNTERS; k++) begin
      apb_access(0, REG_COUNT + 12'(4 * k), '0, '0, 0, '0, '1, $sformatf("COUNT %0d", k), value, completed);
      apb_access(0, REG_LAST_COUNT + 12'(4 * k), '0, '0, 0, '0, '1, $sformatf("LAST_COUNT %0d", k), value, completed);
    end
    foreach (unmapped[i]) begin
      apb_access(0, unmapped[i], '0, '0, 1, '0, '1, "unmapped", value, completed);
      apb_access(1, unmapped[i], '1, 4'hF, 1, '0, '0, "unmapped", value, completed);
    end

    apb_access(1, REG_GAIN, 32'h1234_ABCD, 4'b0001, 0, '0, '0, "GAIN byte 0", value, completed);
    apb_access(0, REG_GAIN, '0, '0, 0, 32'h0000_04CD, '1, "GAIN byte 0", value, completed);
    apb_access(1, REG_GAIN, 32'h1234_ABCD, 4'b1110, 0, '0, '0, "GAIN bytes 3 to 1", value, completed);
    apb_access(0, REG_GAIN, '0, '0, 0, 32'h0000_ABCD, '1, "GAIN bytes 3 to 1", value, completed);
    apb_access(1, REG_GAIN, GAIN_RESET, 4'hF, 0, '0, '0, "GAIN", value, completed);
    apb_access(1, REG_CLIP, '1, 4'hF, 0, '0, '0, "CLIP", value, completed);
    apb_access(0, REG_CLIP, '0, '0, 0, 32'h0000_007F, '1, "CLIP width", value, completed);
    apb_access(1, REG_CLIP, 32'h0000_0055, 4'hF, 0, '0, '0, "CLIP", value, completed);
    apb_access(0, REG_CLIP, '0, '0, 0, 32'h0000_0055, '1, "CLIP", value, completed);
    apb_access(1, REG_CLIP, CLIP_RESET, 4'hF, 0, '0, '0, "CLIP", value, completed);
    apb_access(1, REG_DEADLINE, '1, 4'hF, 0, '0, '0, "DEADLINE", value, completed);
    apb_access(0, REG_DEADLINE, '0, '0, 0, 32'h0000_FFFF, '1, "DEADLINE width", value, completed);
    apb_access(1, REG_DEADLINE, '0, 4'hF, 0, '0, '0, "DEADLINE", value, completed);
    apb_access(1, REG_APRIORI, '1, 4'hF, 0, '0, '0, "APRIORI", value, completed);
    apb_access(0, REG_APRIORI, '0, '0, 0, APRIORI_BITS, '1, "APRIORI width", value, completed);
    apb_access(1, REG_APRIORI, '0, 4'b0100, 0, '0, '0, "APRIORI byte 2", value, completed);
    apb_access(0, REG_APRIORI, '0, '0, 0, APRIORI_BITS & 32'hFF00_FFFF, '1, "APRIORI byte 2", value, completed);
    apb_access(1, REG_APRIORI, '0, 4'hF, 0, '0, '0, "APRIORI", value, completed);
    apb_access(1, REG_IRQ_ENABLE, '1, 4'hF, 0, '0, '0, "IRQ_ENABLE", value, completed);
    apb_access(0, REG_IRQ_ENABLE, '0, '0, 0, IRQ_BITS, '1, "IRQ_ENABLE width", value, completed);
    check(irq === 1'b0, $sformatf("%s: irq raised with IRQ_STATUS clear", phase.scenario));
    apb_access(1, REG_IRQ_ENABLE, '0, 4'hF, 0, '0, '0, "IRQ_ENABLE", value, completed);
    apb_access(0, RU_WINDOW, '0, '0, 0, '0, '0, "RU entry 0", value, completed);
    apb_access(0, REG_STATUS, '0, '0, 0, STATUS_FLUSHING, '1, "STATUS", value, completed);
  endtask

  task automatic drive_apb();
    process::self().srandom(seed + 3);
    if (!abort) read_latency();
    if (phase.regcheck && !abort) check_registers();
    for (int i = 0; i < apb_items.size() && !abort; i++) begin
      apb_item_t item;
      logic [APB_DATA_W-1:0] value;
      bit completed;
      item = apb_items[i];
      if (item.timing.gap > 0 || item.timing.sync != 0 || !turn_ready(item.timing)) begin
        apb.idle();
        await_turn(item.timing, 0);
        if (item.timing.sync != 0) @(posedge clk);
      end
      if (abort) break;
      if (item.op == APB_IRQ) begin
        longint unsigned edge_cycle;
        int timers;
        bit seen;

        // sampled after the deadline checker has taken this edge
        edge_cycle = cycle;
        @(negedge clk);
        seen   = irq;
        timers = deadline_check.irq_level(edge_cycle, item.wdata[4:0]);
        check(irq !== 1'bx && (item.rdata[0] ? seen : timers == 2 || seen == timers[0]), $sformatf(
              "%s: apb item %0d: irq %b, want %b from the model's flags and %0d from the deadline timers",
              phase.scenario,
              i,
              seen,
              item.rdata[0],
              timers
              ));
        @(posedge clk);
      end else begin
        apb_access(item.op == APB_WRITE, item.address, item.wdata, item.strobe, item.slverr, item.rdata, item.mask,
                   $sformatf("item %0d", i), value, completed, item.timing_owned);
        if (abort) break;
        if (item.timing.sync != 0) sync_cycles[item.timing.sync].push_back(apb.access_cycle);
      end
      apb_count <= i + 1;
    end
    apb.idle();
    apb_done = 1;
  endtask

  // reset in mid-traffic once the cut point is passed
  task automatic watch_cut();
    int delay;
    if (phase.cut <= 0) return;
    while (data_count < phase.cut && !phase_over && !abort) @(posedge clk);
    if (phase_over || abort) return;
    delay = $urandom_range(24);
    repeat (delay) @(posedge clk);
    rst_n <= 0;
    cut_done = 1;
    repeat (RESET_CYCLES) @(posedge clk);
    abort = 1;
    apb.abort = 1;
  endtask

  task automatic watchdog(input longint unsigned budget);
    longint unsigned started;
    started = cycle;
    while (!phase_over && !abort) begin
      @(posedge clk);
      if (cycle - started > budget || cycle - last_progress > longint'(PROGRESS_LIMIT)) begin
        fail($sformatf(
             "%s: watchdog after %0d cycles: channel %0d of %0d, data %0d of %0d, a priori %0d of %0d, apb %0d of %0d, llr %0d of %0d",
             phase.scenario,
             cycle - started,
             ch_count,
             ch_items.size(),
             data_count,
             data_items.size(),
             ap_count,
             ap_items.size(),
             apb_count,
             apb_items.size(),
             scoreboard.received,
             scoreboard.expected.size()
             ));
        rst_n <= 0;
        abort = 1;
        apb.abort = 1;
      end
    end
  endtask

  function automatic void check_syncs();
    foreach (sync_parties[id]) begin
      bit met;
      met = sync_cycles.exists(id) && sync_cycles[id].size() == sync_parties[id];
      if (met) for (int k = 1; k < sync_cycles[id].size(); k++) if (sync_cycles[id][k] != sync_cycles[id][0]) met = 0;
      check(met, $sformatf(
            "%s: the %0d items of sync %0d were not presented in one cycle", phase.scenario, sync_parties[id], id));
    end
  endfunction

  // symbols back to back: every start beat taken when presented, the data port never refusing, and the last
  // llr beat L cycles after the last data beat
  function automatic void check_full_rate();
    int symbols;
    longint unsigned took;
    longint unsigned want;
    symbols = 0;
    foreach (data_items[i]) if (data_items[i].tuser[DU_START]) symbols++;
    took = last_llr_accept - first_data_accept + 1;
    want = longint'(symbols) * N_TONE + longint'(scoreboard.meter.latency);
    $display(
        "%s: %0d symbols with a priori information in %0d cycles from the first data beat to the last llr beat, want %0d x %0d + %0d = %0d, data tready low in %0d cycles, %0d start beats refused",
        phase.scenario, symbols, took, symbols, N_TONE, scoreboard.meter.latency, want, data_not_ready, late_starts);
    check(
        symbols > 1 && data_items.size() == symbols * N_TONE, $sformatf(
        "%s: %0d data beats in %0d symbols, not whole symbols back to back", phase.scenario, data_items.size(), symbols
        ));
    check(late_starts == 0, $sformatf("%s: %0d start beats refused in their first cycle", phase.scenario, late_starts));
    check(data_not_ready == 0, $sformatf(
          "%s: data tready low in %0d cycles between the first and the last data beat", phase.scenario, data_not_ready
          ));
    check(took == want, $sformatf(
          "%s: %0d symbols took %0d cycles from the first data beat to the last llr beat, want %0d",
          phase.scenario,
          symbols,
          took,
          want
          ));
  endfunction

  task automatic run_phase();
    string directory;
    longint unsigned budget;
    bit loaded;
    int offset;

    directory = phase.directory;
    if (phase.missing) begin
      fail($sformatf("%s: no vectors, the model has no such scenario", phase.scenario));
      return;
    end
    loaded = read_ch({directory, "/ch_stim.txt"}, ch_items);
    loaded &= read_data({directory, "/data_stim.txt"}, data_items);
    loaded &= read_apb({directory, "/apb_stim.txt"}, apb_items);
    loaded &= read_ap({directory, "/ap_stim.txt"}, ap_items);
    if (!loaded) return;
    sync_parties.delete();
    sync_arrived.delete();
    sync_cycles.delete();
    foreach (ch_items[i]) count_sync(ch_items[i].timing);
    foreach (data_items[i]) count_sync(data_items[i].timing);
    foreach (ap_items[i]) count_sync(ap_items[i].timing);
    foreach (apb_items[i]) count_sync(apb_items[i].timing);
    scoreboard.begin_phase(phase.scenario, directory, phase.hard);
    deadline_check.begin_phase(phase.scenario, directory);
    cover_points.clear_hits();
    wait_check.begin_phase(phase.scenario, directory);
    $display("[%0t] phase %0d: %s from %s, %0d channel, %0d data, %0d a priori, %0d apb items, %0d llr beats expected",
             $time, phase_index, phase.scenario, directory, ch_items.size(), data_items.size(), ap_items.size(),
             apb_items.size(), scoreboard.expected.size());

    budget = 200000 + 16 * (longint'(ch_items.size()) + longint'(data_items.size()) + longint'(ap_items.size()) +
                            8 * longint'(apb_items.size()));
    foreach (data_items[i]) budget += longint'(data_items[i].timing.gap);
    foreach (ap_items[i]) budget += longint'(ap_items[i].timing.gap);
    foreach (ch_items[i]) budget += longint'(ch_items[i].timing.gap);
    foreach (apb_items[i]) budget += longint'(apb_items[i].timing.gap);
    if (phase.ready == READY_LONG || phase.ready == READY_RANDOM) budget *= 3;

    // +stall_seed=N moves the gaps as well as the stalls
    if (!$value$plusargs("stall_seed=%d", offset)) offset = 0;
    seed = 1000 * phase_index + 1 + 100000 * offset;
    abort = 0;
    apb.abort = 0;
    ch_done = 0;
    data_done = 0;
    ap_done = 0;
    apb_done = 0;
    cut_done = 0;
    phase_over = 0;
    drain = 0;
    ch_count = 0;
    ch_settled = 0;
    data_count = 0;
    ap_count = 0;
    apb_count = 0;
    llr_count = 0;
    first_ch_accept = 0;
    first_data_accept = 0;
    first_ap_presented = 0;
    data_window = 0;
    data_not_ready = 0;
    late_starts = 0;
    last_llr_accept = 0;
    ready_mode = phase.ready;
    registered = has_word(phase.needs, "registered");
    perturbed = 0;
    moved_cycles = 0;
    stall_plan.delete();
    stretch_step  = 0;
    last_progress = cycle;

    // With overlap the first beats wait through the last reset cycle and the apb read starts right after it.
    // The stream drivers are forked in one place only, because Verilator inlines each call into its own
    // coroutine.
    fork
      drive_ch();
      drive_data();
      drive_ap();
    join_none
    if (phase.overlap) @(posedge clk);
    rst_n <= 1;
    release_cycle = cycle;
    fork
      drive_apb();
      watch_cut();
      watchdog(budget);
    join_none

    while (!(ch_done && data_done && ap_done && apb_done && scoreboard.all_received()) && !abort) @(posedge clk);
    if (!abort) begin
      drain = 1;
      repeat (2 * LATENCY_MAX + 64) @(posedge clk);
    end
    phase_over = 1;
    while (!(ch_done && data_done && ap_done && apb_done)) @(posedge clk);

    if (phase.overlap && !cut_done && ch_items.size() > 0) begin
      check(first_cycle_item(ch_items[0].timing), $sformatf(
            "%s: the first channel beat waits for earlier commands, so it cannot meet the first cycle after reset",
            phase.scenario
            ));
      check(first_ch_accept == release_cycle + 1, $sformatf(
            "%s: first channel beat accepted %0d cycles after reset release, want 1",
            phase.scenario,
            first_ch_accept - release_cycle
            ));
    end
    if (phase.overlap && !cut_done && data_items.size() > 0) begin
      check(first_cycle_item(data_items[0].timing), $sformatf(
            "%s: the first data beat waits for earlier commands, so it cannot meet the first cycle after reset",
            phase.scenario
            ));
      check(first_data_accept == release_cycle + 1, $sformatf(
            "%s: first data beat accepted %0d cycles after reset release, want 1",
            phase.scenario,
            first_data_accept - release_cycle
            ));
    end
    if (phase.overlap && !cut_done && ap_items.size() > 0) begin
      check(first_cycle_item(ap_items[0].timing), $sformatf(
            "%s: the first a priori beat waits for earlier commands, so it cannot meet the first cycle after reset",
            phase.scenario
            ));
      check(first_ap_presented == release_cycle + 1, $sformatf(
            "%s: first a priori beat presented %0d cycles after reset release, want 1",
            phase.scenario,
            first_ap_presented - release_cycle
            ));
    end
    if (!cut_done) check_syncs();
    if (!cut_done && has_word(phase.needs, "full_rate")) check_full_rate();
    $display("%s: cover %s", phase.scenario, cover_points.hits());
    if (!cut_done) begin
      if (has_word(phase.needs, "claim_behind_swap"))
        check(cover_points.claim_behind_swap > 0, $sformatf("%s: no claim held behind a swap", phase.scenario));
      if (has_word(phase.needs, "slice_full"))
        check(cover_points.channel_slice_full > 0, $sformatf("%s: the channel slice never filled", phase.scenario));
      if (has_word(phase.needs, "held_by_channel"))
        check(cover_points.data_held_by_channel > 0, $sformatf(
              "%s: no data beat waited on a channel record", phase.scenario));
      if (has_word(phase.needs, "released_by_cut"))
        check(cover_points.wait_released_by_cut > 0, $sformatf(
              "%s: no waiting data beat was released by a set cut short", phase.scenario));
      if (has_word(phase.needs, "apriori_joined"))
        check(ap_count == ap_items.size() && ap_count > 0, $sformatf(
              "%s: %0d of %0d a priori beats taken", phase.scenario, ap_count, ap_items.size()));
      if (has_word(phase.needs, "apriori_early"))
        check(cover_points.apriori_early > 0, $sformatf(
              "%s: no a priori beat was taken ahead of its data beat", phase.scenario));
      if (has_word(phase.needs, "apriori_met"))
        check(cover_points.apriori_met > 0, $sformatf(
              "%s: no a priori start beat met its data start beat", phase.scenario));
      if (has_word(phase.needs, "held_by_apriori"))
        check(cover_points.data_held_by_apriori > 0, $sformatf(
              "%s: no data beat waited for a late a priori beat", phase.scenario));
      if (has_word(phase.needs, "apriori_first_cycle"))
        check(cover_points.apriori_first_cycle > 0, $sformatf(
              "%s: no a priori beat was taken in the first cycle after reset", phase.scenario));
      if (has_word(phase.needs, "apriori_repeat"))
        check(cover_points.apriori_repeat > 0, $sformatf(
              "%s: no a priori beat was taken whose tag repeats or falls below the one before", phase.scenario));
      if (has_word(phase.needs, "timeout_exact"))
        check(scoreboard.phase_timeouts() > 0, $sformatf("%s: no a priori time-out was timed", phase.scenario));
      if (has_word(phase.needs, "apriori_flushed"))
        check(port_checks.discarded_after_time_out > 0, $sformatf(
              "%s: no a priori beat was taken while the port flushed after a time-out", phase.scenario));
      if (has_word(phase.needs, "apriori_skip"))
        check(cover_points.apriori_skip > 0, $sformatf(
              "%s: no a priori beat was taken that skips tones of its symbol", phase.scenario));
    end
    if (registered) begin
      check(perturbed > 0, $sformatf(
            "%s: the stream outputs were never tested against this cycle's inputs", phase.scenario));
      check(moved_cycles == 0, $sformatf(
            "%s: in %0d of %0d cycles ch_tready, data_tready, ap_tready, llr_tvalid moved with that cycle's inputs, first %s %0d cycles into the phase",
            phase.scenario,
            moved_cycles,
            perturbed,
            first_moved_what,
            first_moved - release_cycle
            ));
    end
    if (phase.cut > 0)
      check(cut_done, $sformatf("%s: traffic ended before the cut at data beat %0d", phase.scenario, phase.cut));
    scoreboard.end_phase(cut_done || abort, phase.throughput && !cut_done);
    deadline_check.end_phase(cut_done || abort, phase.needs);
    wait_check.end_phase(cut_done || abort);

    // every phase ends in reset
    if (!cut_done) begin
      rst_n <= 0;
      repeat (RESET_CYCLES) @(posedge clk);
    end
    drain = 0;
  endtask

  initial begin
    string vecdir, selected;
    phase_t phases[$];
    int ran;

    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    if (!$value$plusargs("scenario=%s", selected)) selected = "";
    void'($value$plusargs("messages=%d", messages_left));
    void'(read_phases({vecdir, "/run.cfg"}, phases));

    repeat (RESET_CYCLES) @(posedge clk);
    ran = 0;
    foreach (phases[i]) begin
      if (selected != "" && phases[i].scenario != selected) continue;
      phase = phases[i];
      if (!phase.missing) phase.directory = {vecdir, "/", phase.directory};
      phase_index = ran;
      ran++;
      run_phase();
    end
    if (ran == 0) fail($sformatf("no phase of %s/run.cfg matches scenario '%s'", vecdir, selected));

    $display("latency %0d cycles on %0d tones (measured %0d to %0d), register %0d, %0d symbols at full rate",
             scoreboard.meter.latency, scoreboard.meter.tones_measured, scoreboard.meter.latency_min,
             scoreboard.meter.latency_max, scoreboard.meter.latency, scoreboard.meter.symbols_timed);
    $display("%0d tones left the data slice later than the cycle after their data beat, %0d a priori time-outs timed",
             scoreboard.meter.tones_moved, scoreboard.meter.timeouts_measured);
    $display("data wait at most %0d cycles on %0d beats, bound %0d", wait_check.worst, wait_check.beats_measured,
             wait_check.WAIT_BOUND);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0 || checks_passed == 0) $fatal(1, "top-level test failed");
    $finish;
  end

endmodule
