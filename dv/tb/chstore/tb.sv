module tb;

  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  localparam int ENVS = 6;

  logic [ENVS-1:0] done;
  int passed[ENVS];
  int failed[ENVS];
  int passed_total;
  int failed_total;
  longint cycles;

  // short sets behind a short qr, the soak runs here
  chstore_env #(
      .NAME("small"),
      .TONES(64),
      .QR_DELAY(40),
      .SEED(1),
      .SOAK_CYCLES(80000)
  ) u_small (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  // short sets behind the full qr depth, many claims inside the qr
  chstore_env #(
      .NAME("deep"),
      .TONES(64),
      .QR_DELAY(300),
      .SEED(3),
      .SOAK_CYCLES(40000),
      .SET_START_PERMILLE(3)
  ) u_deep (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  chstore_env #(
      .NAME("full"),
      .TONES(4096),
      .SEED(2),
      .SOAK_CYCLES(40000)
  ) u_full (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // the wrapper alone at the table shape, several depth tiles and an odd depth
  ram_check #(
      .NAME ("ram 256x64"),
      .DEPTH(256),
      .WIDTH(64),
      .SEED (11)
  ) u_ram_table (
      .clk   (clk),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  ram_check #(
      .NAME ("ram 8192x40"),
      .DEPTH(8192),
      .WIDTH(40),
      .SEED (12)
  ) u_ram_tiles (
      .clk   (clk),
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  ram_check #(
      .NAME ("ram 300x20"),
      .DEPTH(300),
      .WIDTH(20),
      .SEED (13)
  ) u_ram_odd (
      .clk   (clk),
      .done  (done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // watchdog
  initial begin
    cycles = 0;
    while (done !== '1 && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    passed_total = 0;
    failed_total = done === '1 ? 0 : 1;
    for (int env = 0; env < ENVS; env++) begin
      passed_total += passed[env];
      failed_total += failed[env];
    end
    if (done !== '1) begin
      $error("watchdog: no end after %0d cycles", cycles);
    end
    $display("%0d passed, %0d failed", passed_total, failed_total);
    if (failed_total > 0 || passed_total == 0) begin
      $fatal(1, "chstore testbench failed");
    end
    $finish;
  end

endmodule
