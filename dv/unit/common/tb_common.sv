// Testbench of the shared blocks. The +test name picks one checker, and the
// others stay idle.
module tb_common;

  localparam int unsigned WatchdogCycles = 200_000;

  logic  clk;
  logic  rst_n;
  string test;
  int    seed;
  int    push_percent;
  int    pop_percent;
  int    ready_percent;
  int    hold_percent;
  bit    mid_reset;
  bit    prefill;
  logic  [1:0] host_mode;
  bit    long_reads;

  // Checker selection
  typedef enum int {
    FifoFlop,
    FifoRam,
    Skid,
    Arb5,
    Arb129,
    RamSpFlops,
    RamSp256x256,
    RamSp2048x39,
    RamSp64x256,
    RamSp128x64,
    RamSp256x32,
    Ram1r1wFlops,
    Ram1r1w128,
    Ram1r1wRows,
    Ram1r1w64,
    AxiMux,
    AxiMuxDirect,
    AxiMuxFull,
    Checkers
  } checker_e;

  string checker_names[Checkers] = '{
      "fifo_flop",
      "fifo_ram",
      "skid",
      "arb5",
      "arb129",
      "ram_sp_flops",
      "ram_sp_256x256",
      "ram_sp_2048x39",
      "ram_sp_64x256",
      "ram_sp_128x64",
      "ram_sp_256x32",
      "ram_1r1w_flops",
      "ram_1r1w_128",
      "ram_1r1w_rows",
      "ram_1r1w_64",
      "axi_mux",
      "axi_mux_direct",
      "axi_mux_full"
  };

  logic [Checkers-1:0] enable;
  logic [Checkers-1:0] done;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int selected;
    rst_n  = 1'b0;
    enable = '0;
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("push=%d", push_percent)) push_percent = 60;
    if (!$value$plusargs("pop=%d", pop_percent)) pop_percent = 60;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 0;
    mid_reset = $test$plusargs("mid_reset");
    prefill = $test$plusargs("prefill");
    long_reads = $test$plusargs("long_reads");
    host_mode = {$test$plusargs("w_after_aw") != 0, $test$plusargs("aw_after_w") != 0};
    selected = -1;
    foreach (checker_names[index]) begin
      // A test is named by its checker, optionally followed by a hyphen and a variant
      if (test == checker_names[index]) selected = index;
      else if (test.len() > checker_names[index].len() && test.substr(
              0, checker_names[index].len()
          ) == {checker_names[index], "-"})
        selected = index;
    end
    if (selected < 0) $fatal(1, "unknown test %s", test);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    enable[selected] = 1'b1;
    wait (done[selected]);
    repeat (5) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test, WatchdogCycles);
  end

  // FIFOs
  tb_fifo_check #(
      .Width(16),
      .Depth(5)
  ) u_fifo_flop (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable[FifoFlop]),
      .seed        (seed),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .mid_reset   (mid_reset),
      .prefill     (prefill),
      .done        (done[FifoFlop])
  );

  tb_fifo_check #(
      .Width(72),
      .Depth(200)
  ) u_fifo_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable[FifoRam]),
      .seed        (seed),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .mid_reset   (mid_reset),
      .prefill     (prefill),
      .done        (done[FifoRam])
  );

  tb_skid_check u_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable[Skid]),
      .seed        (seed),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .done        (done[Skid])
  );

  // Arbiters
  tb_arb_check #(
      .Requesters(5)
  ) u_arb5 (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable[Arb5]),
      .seed           (seed),
      .request_percent(push_percent),
      .accept_percent (ready_percent),
      .hold_percent   (hold_percent),
      .done           (done[Arb5])
  );

  tb_arb_check #(
      .Requesters(129)
  ) u_arb129 (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable[Arb129]),
      .seed           (seed),
      .request_percent(push_percent),
      .accept_percent (ready_percent),
      .hold_percent   (hold_percent),
      .done           (done[Arb129])
  );

  // Single-port RAMs
  tb_ram_check #(
      .Depth    (32),
      .Width    (16),
      .OutputReg(1'b0)
  ) u_ram_sp_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[RamSpFlops]),
      .seed  (seed),
      .done  (done[RamSpFlops])
  );

  tb_ram_check #(
      .Depth    (300),
      .Width    (300),
      .OutputReg(1'b1)
  ) u_ram_sp_256x256 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[RamSp256x256]),
      .seed  (seed),
      .done  (done[RamSp256x256])
  );

  tb_ram_check #(
      .Depth    (600),
      .Width    (20),
      .OutputReg(1'b0)
  ) u_ram_sp_2048x39 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[RamSp2048x39]),
      .seed  (seed),
      .done  (done[RamSp2048x39])
  );

  tb_ram_check #(
      .Depth    (64),
      .Width    (100),
      .OutputReg(1'b1)
  ) u_ram_sp_64x256 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[RamSp64x256]),
      .seed  (seed),
      .done  (done[RamSp64x256])
  );

  tb_ram_check #(
      .Depth    (200),
      .Width    (50),
      .OutputReg(1'b0)
  ) u_ram_sp_128x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[RamSp128x64]),
      .seed  (seed),
      .done  (done[RamSp128x64])
  );

  tb_ram_check #(
      .Depth    (200),
      .Width    (30),
      .OutputReg(1'b1)
  ) u_ram_sp_256x32 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[RamSp256x32]),
      .seed  (seed),
      .done  (done[RamSp256x32])
  );

  // 1R1W RAMs
  tb_ram_check #(
      .DualPort (1'b1),
      .Depth    (16),
      .Width    (8),
      .OutputReg(1'b1)
  ) u_ram_1r1w_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[Ram1r1wFlops]),
      .seed  (seed),
      .done  (done[Ram1r1wFlops])
  );

  tb_ram_check #(
      .DualPort (1'b1),
      .Depth    (100),
      .Width    (72),
      .OutputReg(1'b0)
  ) u_ram_1r1w_128 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[Ram1r1w128]),
      .seed  (seed),
      .done  (done[Ram1r1w128])
  );

  tb_ram_check #(
      .DualPort (1'b1),
      .Depth    (300),
      .Width    (40),
      .OutputReg(1'b1)
  ) u_ram_1r1w_rows (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[Ram1r1wRows]),
      .seed  (seed),
      .done  (done[Ram1r1wRows])
  );

  tb_ram_check #(
      .DualPort (1'b1),
      .Depth    (64),
      .Width    (80),
      .OutputReg(1'b0)
  ) u_ram_1r1w_64 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable[Ram1r1w64]),
      .seed  (seed),
      .done  (done[Ram1r1w64])
  );

  // Host AXI mux. Client 0's bound lies between a floor that lets one or two
  // bursts of up to four beats through and a small limit, so that its samples
  // settle within a few thousand cycles. The direct instance has a floor of
  // one such burst.
  tb_axi_mux_check #(
      .HostRegs     (1'b1),
      .ReadBeatLimit(32),
      .ReadBeatFloor(8),
      .ReadBeatSlack(2)
  ) u_axi_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable[AxiMux]),
      .seed         (seed),
      .ready_percent(ready_percent),
      .host_mode    (host_mode),
      .long_reads   (long_reads),
      .mid_reset    (mid_reset),
      .done         (done[AxiMux])
  );

  tb_axi_mux_check #(
      .HostRegs     (1'b0),
      .ReadBeatLimit(20),
      .ReadBeatFloor(4),
      .ReadBeatSlack(2)
  ) u_axi_mux_direct (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable[AxiMuxDirect]),
      .seed         (seed),
      .ready_percent(ready_percent),
      .host_mode    (host_mode),
      .long_reads   (long_reads),
      .mid_reset    (mid_reset),
      .done         (done[AxiMuxDirect])
  );

  // The shipped bound: limit 1,024, floor 64 and slack 32
  tb_axi_mux_check #(
      .Bursts       (200),
      .HostRegs     (1'b1),
      .ReadBeatLimit(1024),
      .ReadBeatFloor(64),
      .ReadBeatSlack(32)
  ) u_axi_mux_full (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable[AxiMuxFull]),
      .seed         (seed),
      .ready_percent(ready_percent),
      .host_mode    (host_mode),
      .long_reads   (long_reads),
      .mid_reset    (mid_reset),
      .done         (done[AxiMuxFull])
  );

endmodule
