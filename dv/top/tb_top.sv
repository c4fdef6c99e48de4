// Top-level testbench of cbg_top
module tb_top;
  import cbg_pkg::*;
  import cbg_top_tb_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgFull;
  // The gate-level test runs the netlist of the layout top under this
  // testbench, so its register checks expect the layout configuration
`ifdef CBG_GATE_LEVEL
  localparam cbg_cfg_t BuiltCfg = CbgCfgLayout;
`else
  localparam cbg_cfg_t BuiltCfg = Cfg;
`endif
  localparam longint unsigned DefaultWatchdog = 3_000_000;

  logic clk = 0;
  logic rst_n;

  // Two time units per phase; the models drive on the falling edge and
  // sample one unit later
  always #2 clk = ~clk;

  cbg_reset_if reset_if (.clk(clk));
  cbg_axil_if bar_if (.clk(clk));
  cbg_axil_if mgmt_if (.clk(clk));
  cbg_haxi_if host_if (.clk(clk));
  cbg_daxi_if #(.IdW(Cfg.DramIdW)) dram_if (.clk(clk));
  cbg_flash_if flash_if (.clk(clk));

  assign rst_n = reset_if.rst_n;

  cbg_top #(
      .Cfg(Cfg)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_bar_awvalid   (bar_if.awvalid),
      .s_bar_awready   (bar_if.awready),
      .s_bar_awaddr    (bar_if.awaddr),
      .s_bar_wvalid    (bar_if.wvalid),
      .s_bar_wready    (bar_if.wready),
      .s_bar_wdata     (bar_if.wdata),
      .s_bar_wstrb     (bar_if.wstrb),
      .s_bar_bvalid    (bar_if.bvalid),
      .s_bar_bready    (bar_if.bready),
      .s_bar_bresp     (bar_if.bresp),
      .s_bar_arvalid   (bar_if.arvalid),
      .s_bar_arready   (bar_if.arready),
      .s_bar_araddr    (bar_if.araddr),
      .s_bar_rvalid    (bar_if.rvalid),
      .s_bar_rready    (bar_if.rready),
      .s_bar_rdata     (bar_if.rdata),
      .s_bar_rresp     (bar_if.rresp),
      .m_host_awvalid  (host_if.awvalid),
      .m_host_awready  (host_if.awready),
      .m_host_awid     (host_if.awid),
      .m_host_awaddr   (host_if.awaddr),
      .m_host_awlen    (host_if.awlen),
      .m_host_awsize   (host_if.awsize),
      .m_host_awburst  (host_if.awburst),
      .m_host_wvalid   (host_if.wvalid),
      .m_host_wready   (host_if.wready),
      .m_host_wdata    (host_if.wdata),
      .m_host_wstrb    (host_if.wstrb),
      .m_host_wlast    (host_if.wlast),
      .m_host_bvalid   (host_if.bvalid),
      .m_host_bready   (host_if.bready),
      .m_host_bid      (host_if.bid),
      .m_host_bresp    (host_if.bresp),
      .m_host_arvalid  (host_if.arvalid),
      .m_host_arready  (host_if.arready),
      .m_host_arid     (host_if.arid),
      .m_host_araddr   (host_if.araddr),
      .m_host_arlen    (host_if.arlen),
      .m_host_arsize   (host_if.arsize),
      .m_host_arburst  (host_if.arburst),
      .m_host_rvalid   (host_if.rvalid),
      .m_host_rready   (host_if.rready),
      .m_host_rid      (host_if.rid),
      .m_host_rdata    (host_if.rdata),
      .m_host_rresp    (host_if.rresp),
      .m_host_rlast    (host_if.rlast),
      .msix_valid      (host_if.msix_valid),
      .msix_ready      (host_if.msix_ready),
      .msix_vector     (host_if.msix_vector),
      .m_dram_awvalid  (dram_if.awvalid),
      .m_dram_awready  (dram_if.awready),
      .m_dram_awid     (dram_if.awid),
      .m_dram_awaddr   (dram_if.awaddr),
      .m_dram_awlen    (dram_if.awlen),
      .m_dram_awsize   (dram_if.awsize),
      .m_dram_awburst  (dram_if.awburst),
      .m_dram_wvalid   (dram_if.wvalid),
      .m_dram_wready   (dram_if.wready),
      .m_dram_wdata    (dram_if.wdata),
      .m_dram_wstrb    (dram_if.wstrb),
      .m_dram_wlast    (dram_if.wlast),
      .m_dram_bvalid   (dram_if.bvalid),
      .m_dram_bready   (dram_if.bready),
      .m_dram_bid      (dram_if.bid),
      .m_dram_bresp    (dram_if.bresp),
      .m_dram_arvalid  (dram_if.arvalid),
      .m_dram_arready  (dram_if.arready),
      .m_dram_arid     (dram_if.arid),
      .m_dram_araddr   (dram_if.araddr),
      .m_dram_arlen    (dram_if.arlen),
      .m_dram_arsize   (dram_if.arsize),
      .m_dram_arburst  (dram_if.arburst),
      .m_dram_rvalid   (dram_if.rvalid),
      .m_dram_rready   (dram_if.rready),
      .m_dram_rid      (dram_if.rid),
      .m_dram_rdata    (dram_if.rdata),
      .m_dram_rresp    (dram_if.rresp),
      .m_dram_rlast    (dram_if.rlast),
      .flash_cmd_valid (flash_if.cmd_valid),
      .flash_cmd_ready (flash_if.cmd_ready),
      .flash_cmd_tag   (flash_if.cmd_tag),
      .flash_cmd_op    (flash_if.cmd_op),
      .flash_cmd_fua   (flash_if.cmd_fua),
      .flash_cmd_domain(flash_if.cmd_domain),
      .flash_cmd_block (flash_if.cmd_block),
      .flash_cpl_valid (flash_if.cpl_valid),
      .flash_cpl_ready (flash_if.cpl_ready),
      .flash_cpl_tag   (flash_if.cpl_tag),
      .flash_cpl_status(flash_if.cpl_status),
      .flash_wr_tvalid (flash_if.wr_tvalid),
      .flash_wr_tready (flash_if.wr_tready),
      .flash_wr_tdata  (flash_if.wr_tdata),
      .flash_wr_tlast  (flash_if.wr_tlast),
      .flash_wr_tid    (flash_if.wr_tid),
      .flash_rd_tvalid (flash_if.rd_tvalid),
      .flash_rd_tready (flash_if.rd_tready),
      .flash_rd_tdata  (flash_if.rd_tdata),
      .flash_rd_tlast  (flash_if.rd_tlast),
      .flash_rd_tid    (flash_if.rd_tid),
      .s_mgmt_awvalid  (mgmt_if.awvalid),
      .s_mgmt_awready  (mgmt_if.awready),
      .s_mgmt_awaddr   (mgmt_if.awaddr),
      .s_mgmt_wvalid   (mgmt_if.wvalid),
      .s_mgmt_wready   (mgmt_if.wready),
      .s_mgmt_wdata    (mgmt_if.wdata),
      .s_mgmt_wstrb    (mgmt_if.wstrb),
      .s_mgmt_bvalid   (mgmt_if.bvalid),
      .s_mgmt_bready   (mgmt_if.bready),
      .s_mgmt_bresp    (mgmt_if.bresp),
      .s_mgmt_arvalid  (mgmt_if.arvalid),
      .s_mgmt_arready  (mgmt_if.arready),
      .s_mgmt_araddr   (mgmt_if.araddr),
      .s_mgmt_rvalid   (mgmt_if.rvalid),
      .s_mgmt_rready   (mgmt_if.rready),
      .s_mgmt_rdata    (mgmt_if.rdata),
      .s_mgmt_rresp    (mgmt_if.rresp),
      .mgmt_irq        (mgmt_if.irq)
  );

  // Host read bound at the pins
  cbg_top_read_bound_check #(
      .HostReadBeats(BuiltCfg.HostReadBeats)
  ) read_bound (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(host_if.arvalid),
      .arready(host_if.arready),
      .arid   (host_if.arid),
      .arlen  (host_if.arlen),
      .rvalid (host_if.rvalid),
      .rready (host_if.rready),
      .rid    (host_if.rid),
      .rlast  (host_if.rlast)
  );

  // Cycle count for the models
  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // Outputs checked while the block is in reset
  logic [24:0] reset_levels;
  assign reset_levels = {
    bar_if.awready,
    bar_if.wready,
    bar_if.bvalid,
    bar_if.arready,
    bar_if.rvalid,
    mgmt_if.awready,
    mgmt_if.wready,
    mgmt_if.bvalid,
    mgmt_if.arready,
    mgmt_if.rvalid,
    host_if.awvalid,
    host_if.wvalid,
    host_if.bready,
    host_if.arvalid,
    host_if.rready,
    host_if.msix_valid,
    dram_if.awvalid,
    dram_if.wvalid,
    dram_if.bready,
    dram_if.arvalid,
    dram_if.rready,
    flash_if.cmd_valid,
    flash_if.cpl_ready,
    flash_if.wr_tvalid,
    flash_if.rd_tready
  };

  // Nothing is offered or accepted while the block is in reset
  function automatic string high_in_reset(logic [24:0] levels);
    string names = "";
    string labels[25] = '{
        "s_bar_awready",
        "s_bar_wready",
        "s_bar_bvalid",
        "s_bar_arready",
        "s_bar_rvalid",
        "s_mgmt_awready",
        "s_mgmt_wready",
        "s_mgmt_bvalid",
        "s_mgmt_arready",
        "s_mgmt_rvalid",
        "m_host_awvalid",
        "m_host_wvalid",
        "m_host_bready",
        "m_host_arvalid",
        "m_host_rready",
        "msix_valid",
        "m_dram_awvalid",
        "m_dram_wvalid",
        "m_dram_bready",
        "m_dram_arvalid",
        "m_dram_rready",
        "flash_cmd_valid",
        "flash_cpl_ready",
        "flash_wr_tvalid",
        "flash_rd_tready"
    };
    foreach (labels[i]) if (levels[24-i] !== 1'b0) names = {names, " ", labels[i]};
    return names;
  endfunction

  // Checked by the reset tests only, so that one fault here does not hide
  // every other result
  bit check_reset_outputs;

  always @(negedge clk) begin
    if (check_reset_outputs && rst_n === 1'b0) begin
      // Assigned as a statement: an initializer here would run only once, at
      // time zero, because the block's variables are static
      string names;
      names = high_in_reset(reset_levels);
      if (names != "") $error("tb: not low during reset:%s", names);
    end
  end

  // Outputs are known once out of reset
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(
              {
                bar_if.awready,
                bar_if.wready,
                bar_if.bvalid,
                bar_if.arready,
                bar_if.rvalid,
                mgmt_if.awready,
                mgmt_if.wready,
                mgmt_if.bvalid,
                mgmt_if.arready,
                mgmt_if.rvalid,
                mgmt_if.irq,
                host_if.awvalid,
                host_if.wvalid,
                host_if.bready,
                host_if.arvalid,
                host_if.rready,
                host_if.msix_valid,
                dram_if.awvalid,
                dram_if.wvalid,
                dram_if.bready,
                dram_if.arvalid,
                dram_if.rready,
                flash_if.cmd_valid,
                flash_if.cpl_ready,
                flash_if.wr_tvalid,
                flash_if.rd_tready
              }
          )) begin
        $error("tb: a control output is unknown");
      end
    end
  end

  // Valid payloads stay put until ready
  property stable_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (stable_until_ready(
      host_if.awvalid, host_if.awready, {host_if.awid, host_if.awaddr, host_if.awlen}
  ));
  assert property (stable_until_ready(
      host_if.arvalid, host_if.arready, {host_if.arid, host_if.araddr, host_if.arlen}
  ));
  assert property (stable_until_ready(
      host_if.wvalid, host_if.wready, {host_if.wdata, host_if.wstrb, host_if.wlast}
  ));
  assert property (stable_until_ready(host_if.msix_valid, host_if.msix_ready, host_if.msix_vector));
  assert property (stable_until_ready(
      dram_if.awvalid, dram_if.awready, {dram_if.awid, dram_if.awaddr}
  ));
  assert property (stable_until_ready(
      dram_if.arvalid, dram_if.arready, {dram_if.arid, dram_if.araddr}
  ));
  assert property (stable_until_ready(
      dram_if.wvalid, dram_if.wready, {dram_if.wdata, dram_if.wlast}
  ));
  assert property (stable_until_ready(
      flash_if.cmd_valid,
      flash_if.cmd_ready,
      {
        flash_if.cmd_tag, flash_if.cmd_op, flash_if.cmd_block
      }
  ));
  assert property (stable_until_ready(
      flash_if.wr_tvalid,
      flash_if.wr_tready,
      {
        flash_if.wr_tdata, flash_if.wr_tid, flash_if.wr_tlast
      }
  ));
  assert property (stable_until_ready(bar_if.bvalid, bar_if.bready, bar_if.bresp));
  assert property (stable_until_ready(bar_if.rvalid, bar_if.rready, bar_if.rdata));
  assert property (stable_until_ready(mgmt_if.rvalid, mgmt_if.rready, mgmt_if.rdata));

  // Watchdog
  longint unsigned watchdog;
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = DefaultWatchdog;
    wait (tb_cycle >= watchdog);
    $fatal(1, "tb: watchdog expired at cycle %0d", tb_cycle);
  end

  initial begin
    string test;
    longint unsigned seed;
    cbg_top_env env;
    cbg_top_tests tests;
    if (!$value$plusargs("test=%s", test)) test = "unique_writes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb: test %s seed %0d", test, seed);
    check_reset_outputs = test inside {"first_cycle_access", "reset_mid_traffic", "planned_reset"};

    // Power-on reset starts with a falling edge, as the asynchronous reset
    // of every flop needs an event in simulation
    reset_if.rst_n = 1;
    #1;
    reset_if.rst_n = 0;
    env = new(reset_if, host_if, bar_if, mgmt_if, dram_if, flash_if, seed);
    env.cfg.sgl = BuiltCfg.Sgl != 0;
    env.cfg.build_engines = BuiltCfg.NumEngines;
    env.cfg.build_tags = BuiltCfg.NumTags;
    env.enter_reset();
    env.start_models();
    tests = new(env);
    repeat (8) @(negedge clk);
    reset_if.rst_n = 1;
    env.leave_reset();

    tests.run(test);

    env.report();
    read_bound.report();
    if (tests.failures == 0 && env.sb.errors == 0 && env.image.errors == 0 &&
        env.host.errors == 0 && read_bound.violations == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb: %0d test, %0d scoreboard, %0d image, %0d host and %0d read bound errors",
             tests.failures, env.sb.errors, env.image.errors, env.host.errors,
             read_bound.violations);
    end
    $finish;
  end
endmodule
