// cbg_qos against a register model, a token bucket reference and a firmware model of the mailbox
`timescale 1ns / 1ps

module tb_qos;
  import cbg_pkg::*;
  import cbg_regs_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgFull;
  localparam int NumNs = Cfg.NumNs;
  localparam int NumDomains = Cfg.NumDomains;

  // Reset share of every domain, a sixteenth of the 256-entry store
  localparam int CtShareReset = 16;

  // BUILD as documented: SGL (0), compression (1, not built), engines (15:8), tags (31:16)
  localparam logic [31:0] BuildExpected = {
    16'(Cfg.NumTags), 8'(Cfg.NumEngines), 6'b0, 1'b0, Cfg.Sgl != 0
  };

  string test_name;
  int unsigned seed = 0;
  int errors = 0;
  int unsigned cycle = 0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic s_bar_awvalid, s_bar_awready, s_bar_wvalid, s_bar_wready, s_bar_bvalid, s_bar_bready;
  logic s_bar_arvalid, s_bar_arready, s_bar_rvalid, s_bar_rready;
  logic [15:0] s_bar_awaddr, s_bar_araddr;
  logic [31:0] s_bar_wdata, s_bar_rdata;
  logic [3:0] s_bar_wstrb;
  logic [1:0] s_bar_bresp, s_bar_rresp;
  logic s_mgmt_awvalid, s_mgmt_awready, s_mgmt_wvalid, s_mgmt_wready, s_mgmt_bvalid, s_mgmt_bready;
  logic s_mgmt_arvalid, s_mgmt_arready, s_mgmt_rvalid, s_mgmt_rready;
  logic [15:0] s_mgmt_awaddr, s_mgmt_araddr;
  logic [31:0] s_mgmt_wdata, s_mgmt_rdata;
  logic [3:0] s_mgmt_wstrb;
  logic [1:0] s_mgmt_bresp, s_mgmt_rresp;
  logic mgmt_irq;
  logic sq_db_valid, cq_db_valid;
  doorbell_t sq_db, cq_db;
  logic tbl_wr_valid;
  tbl_wr_t tbl_wr;
  glb_cfg_t glb_cfg;
  ns_cfg_t ns_cfg[NumNs];
  dom_cfg_t dom_cfg[NumDomains];
  logic ct_seed_valid;
  dom_t ct_seed_domain;
  ct_class_e ct_seed_class;
  logic [HeldW-1:0] held_cycles;
  logic ct_early_valid;
  dom_t ct_early_domain;
  logic admin_sqe_valid, admin_sqe_ready;
  admin_sqe_t admin_sqe;
  logic admin_cpl_valid, admin_cpl_ready;
  admin_cpl_t admin_cpl;
  logic admin_dma_valid, admin_dma_ready;
  admin_dma_req_t admin_dma_req;
  logic admin_dma_rsp_valid;
  admin_dma_rsp_t admin_dma_rsp;
  logic cb_rd_valid, cb_rd_ready, cb_rd_rsp_valid;
  cb_rd_req_t cb_rd;
  cb_rd_rsp_t cb_rd_rsp;
  logic cb_wr_valid, cb_wr_ready;
  cb_wr_req_t cb_wr;
  logic dispatch_valid;
  dispatch_t dispatch;
  logic [NumNs-1:0] ns_eligible;
  qid_t sq_count_qid;
  logic [SlotW:0] sq_count;
  logic slots_idle, tasks_idle, dma_idle, cq_idle, sha_idle, backend_idle, cache_idle;
  logic clean_req, clean_busy;
  logic ring_load_valid;
  block_t ring_load_head, ring_load_tail, ring_head, ring_tail;
  event_t events;
  stat_t  stats;

  cbg_qos #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_bar_awvalid(s_bar_awvalid),
      .s_bar_awready(s_bar_awready),
      .s_bar_awaddr(s_bar_awaddr),
      .s_bar_wvalid(s_bar_wvalid),
      .s_bar_wready(s_bar_wready),
      .s_bar_wdata(s_bar_wdata),
      .s_bar_wstrb(s_bar_wstrb),
      .s_bar_bvalid(s_bar_bvalid),
      .s_bar_bready(s_bar_bready),
      .s_bar_bresp(s_bar_bresp),
      .s_bar_arvalid(s_bar_arvalid),
      .s_bar_arready(s_bar_arready),
      .s_bar_araddr(s_bar_araddr),
      .s_bar_rvalid(s_bar_rvalid),
      .s_bar_rready(s_bar_rready),
      .s_bar_rdata(s_bar_rdata),
      .s_bar_rresp(s_bar_rresp),
      .s_mgmt_awvalid(s_mgmt_awvalid),
      .s_mgmt_awready(s_mgmt_awready),
      .s_mgmt_awaddr(s_mgmt_awaddr),
      .s_mgmt_wvalid(s_mgmt_wvalid),
      .s_mgmt_wready(s_mgmt_wready),
      .s_mgmt_wdata(s_mgmt_wdata),
      .s_mgmt_wstrb(s_mgmt_wstrb),
      .s_mgmt_bvalid(s_mgmt_bvalid),
      .s_mgmt_bready(s_mgmt_bready),
      .s_mgmt_bresp(s_mgmt_bresp),
      .s_mgmt_arvalid(s_mgmt_arvalid),
      .s_mgmt_arready(s_mgmt_arready),
      .s_mgmt_araddr(s_mgmt_araddr),
      .s_mgmt_rvalid(s_mgmt_rvalid),
      .s_mgmt_rready(s_mgmt_rready),
      .s_mgmt_rdata(s_mgmt_rdata),
      .s_mgmt_rresp(s_mgmt_rresp),
      .mgmt_irq(mgmt_irq),
      .sq_db_valid(sq_db_valid),
      .sq_db(sq_db),
      .cq_db_valid(cq_db_valid),
      .cq_db(cq_db),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .glb_cfg(glb_cfg),
      .ns_cfg(ns_cfg),
      .dom_cfg(dom_cfg),
      .ct_seed_valid(ct_seed_valid),
      .ct_seed_domain(ct_seed_domain),
      .ct_seed_class(ct_seed_class),
      .admin_sqe_valid(admin_sqe_valid),
      .admin_sqe_ready(admin_sqe_ready),
      .admin_sqe(admin_sqe),
      .admin_cpl_valid(admin_cpl_valid),
      .admin_cpl_ready(admin_cpl_ready),
      .admin_cpl(admin_cpl),
      .admin_dma_valid(admin_dma_valid),
      .admin_dma_ready(admin_dma_ready),
      .admin_dma_req(admin_dma_req),
      .admin_dma_rsp_valid(admin_dma_rsp_valid),
      .admin_dma_rsp(admin_dma_rsp),
      .cb_rd_valid(cb_rd_valid),
      .cb_rd_ready(cb_rd_ready),
      .cb_rd(cb_rd),
      .cb_rd_rsp_valid(cb_rd_rsp_valid),
      .cb_rd_rsp(cb_rd_rsp),
      .cb_wr_valid(cb_wr_valid),
      .cb_wr_ready(cb_wr_ready),
      .cb_wr(cb_wr),
      .dispatch_valid(dispatch_valid),
      .dispatch(dispatch),
      .ns_eligible(ns_eligible),
      .sq_count_qid(sq_count_qid),
      .sq_count(sq_count),
      .slots_idle(slots_idle),
      .tasks_idle(tasks_idle),
      .dma_idle(dma_idle),
      .cq_idle(cq_idle),
      .sha_idle(sha_idle),
      .backend_idle(backend_idle),
      .cache_idle(cache_idle),
      .clean_req(clean_req),
      .clean_busy(clean_busy),
      .ring_load_valid(ring_load_valid),
      .ring_load_head(ring_load_head),
      .ring_load_tail(ring_load_tail),
      .ring_head(ring_head),
      .ring_tail(ring_tail),
      .events(events),
      .stats(stats),
      .held_cycles(held_cycles),
      .ct_early_valid(ct_early_valid),
      .ct_early_domain(ct_early_domain)
  );

  function automatic bit coin(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite masters
  // ---------------------------------------------------------------------------

  bit s_mgmt_awready_seen = 0, s_mgmt_arready_seen = 0, s_mgmt_b_seen = 0, s_mgmt_r_seen = 0;
  bit s_bar_awready_seen = 0, s_bar_arready_seen = 0, s_bar_b_seen = 0, s_bar_r_seen = 0;
  logic [31:0] s_mgmt_r_data, s_bar_r_data;
  int ready_percent = 100;

  task automatic mgmt_write(logic [15:0] addr, logic [31:0] data);
    @(posedge clk);
    #1;
    s_mgmt_awvalid = 1'b1;
    s_mgmt_wvalid  = 1'b1;
    s_mgmt_awaddr  = addr;
    s_mgmt_wdata   = data;
    s_mgmt_wstrb   = 4'hF;
    do @(posedge clk); while (!(s_mgmt_awvalid && s_mgmt_awready_seen));
    #1;
    s_mgmt_awvalid = 1'b0;
    s_mgmt_wvalid  = 1'b0;
    while (!s_mgmt_b_seen) @(posedge clk);
    #1;
  endtask

  task automatic mgmt_read(logic [15:0] addr, output logic [31:0] data);
    @(posedge clk);
    #1;
    s_mgmt_arvalid = 1'b1;
    s_mgmt_araddr  = addr;
    do @(posedge clk); while (!s_mgmt_arready_seen);
    #1;
    s_mgmt_arvalid = 1'b0;
    while (!s_mgmt_r_seen) @(posedge clk);
    data = s_mgmt_r_data;
  endtask

  task automatic bar_write(logic [15:0] addr, logic [31:0] data);
    @(posedge clk);
    #1;
    s_bar_awvalid = 1'b1;
    s_bar_wvalid  = 1'b1;
    s_bar_awaddr  = addr;
    s_bar_wdata   = data;
    s_bar_wstrb   = 4'hF;
    do @(posedge clk); while (!s_bar_awready_seen);
    #1;
    s_bar_awvalid = 1'b0;
    s_bar_wvalid  = 1'b0;
    while (!s_bar_b_seen) @(posedge clk);
    #1;
  endtask

  task automatic bar_read(logic [15:0] addr, output logic [31:0] data);
    @(posedge clk);
    #1;
    s_bar_arvalid = 1'b1;
    s_bar_araddr  = addr;
    do @(posedge clk); while (!s_bar_arready_seen);
    #1;
    s_bar_arvalid = 1'b0;
    while (!s_bar_r_seen) @(posedge clk);
    data = s_bar_r_data;
  endtask

  // Handshake flags seen at the falling edge; responses are taken with random delays

  always @(posedge clk) begin
    #1;
    s_mgmt_bready = coin(ready_percent);
    s_mgmt_rready = coin(ready_percent);
    s_bar_bready  = coin(ready_percent);
    s_bar_rready  = coin(ready_percent);
  end

  always @(negedge clk) begin
    s_mgmt_awready_seen = s_mgmt_awvalid && s_mgmt_awready;
    s_mgmt_arready_seen = s_mgmt_arvalid && s_mgmt_arready;
    s_mgmt_b_seen = s_mgmt_bvalid && s_mgmt_bready;
    s_mgmt_r_seen = s_mgmt_rvalid && s_mgmt_rready;
    if (s_mgmt_r_seen) s_mgmt_r_data = s_mgmt_rdata;
    s_bar_awready_seen = s_bar_awvalid && s_bar_awready;
    s_bar_arready_seen = s_bar_arvalid && s_bar_arready;
    s_bar_b_seen = s_bar_bvalid && s_bar_bready;
    s_bar_r_seen = s_bar_rvalid && s_bar_rready;
    if (s_bar_r_seen) s_bar_r_data = s_bar_rdata;
    if (rst_n && ((s_mgmt_b_seen && s_mgmt_bresp != 0) || (s_mgmt_r_seen && s_mgmt_rresp != 0) ||
                  (s_bar_b_seen && s_bar_bresp != 0) || (s_bar_r_seen && s_bar_rresp != 0))) begin
      fail("AXI4-Lite response other than OKAY");
    end
  end

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  typedef enum {
    RegRw,
    RegRo
  } access_e;

  typedef struct {
    access_e access;
    logic [31:0] mask;
    logic [31:0] value;
  } model_reg_t;

  model_reg_t model[int];

  function automatic void add_reg(int addr, logic [31:0] mask, access_e access = RegRw,
                                  logic [31:0] value = 32'h0);
    model[addr] = '{access, mask, value};
  endfunction

  function automatic void build_model();
    model.delete();
    add_reg(CsrId, 32'h0, RegRo, CsrIdValue);
    add_reg(CsrVersion, 32'h0, RegRo, CsrVersionValue);
    add_reg(CsrSizes0, 32'h0, RegRo, {16'd1024, 16'd129});
    add_reg(CsrSizes1, 32'h0, RegRo, {16'd256, 8'd16, 8'd32});
    add_reg(CsrBuild, 32'h0, RegRo, BuildExpected);
    add_reg(CsrGlbCtrl, 32'h0000_0F77);
    add_reg(CsrGlbWrr, 32'h00FF_FFFF);
    add_reg(CsrIndexBaseLo, 32'hFFFF_FFFF);
    add_reg(CsrIndexBaseHi, 32'h0000_00FF);
    add_reg(CsrIndexBuckets, 32'h0000_001F);
    add_reg(CsrBlkTableLo, 32'hFFFF_FFFF);
    add_reg(CsrBlkTableHi, 32'h0000_00FF);
    add_reg(CsrBlkCountLo, 32'hFFFF_FFFF);
    add_reg(CsrBlkCountHi, 32'h0000_00FF);
    add_reg(CsrRingBaseLo, 32'hFFFF_FFFF);
    add_reg(CsrRingBaseHi, 32'h0000_00FF);
    add_reg(CsrRingEntriesLo, 32'hFFFF_FFFF);
    add_reg(CsrRingEntriesHi, 32'h0000_00FF);
    add_reg(CsrSlotPool, 32'h03FF_03FF);
    add_reg(CsrSharedPool, 32'h01FF_01FF);
    add_reg(CsrSqCountQid, 32'h0000_00FF);
    add_reg(CsrRingLoadHeadLo, 32'hFFFF_FFFF);
    add_reg(CsrRingLoadHeadHi, 32'h0000_00FF);
    add_reg(CsrRingLoadTailLo, 32'hFFFF_FFFF);
    add_reg(CsrRingLoadTailHi, 32'h0000_00FF);
    add_reg(CsrEventEnable, 32'h0000_03FF);
    add_reg(CsrCplSlot, 32'h0000_03FF);
    add_reg(CsrCplDw0, 32'hFFFF_FFFF);
    add_reg(CsrCplStatus, 32'h0000_07FF);
    add_reg(CsrCplDiscard, 32'h0000_0001);
    add_reg(CsrDmaPrp1Lo, 32'hFFFF_FFFF);
    add_reg(CsrDmaPrp1Hi, 32'hFFFF_FFFF);
    add_reg(CsrDmaPrp2Lo, 32'hFFFF_FFFF);
    add_reg(CsrDmaPrp2Hi, 32'hFFFF_FFFF);
    add_reg(CsrDmaCtrl, 32'h0001_1FFF);
    for (int word = 0; word < 16; word++) add_reg(CsrLineDword + 4 * word, 32'hFFFF_FFFF);
    for (int ns = 0; ns < NumNs; ns++) begin
      int base = CsrNs + NsStride * ns;
      add_reg(base + NsCtrl, 32'h0000_0F1F);
      add_reg(base + NsSizeLo, 32'hFFFF_FFFF);
      add_reg(base + NsSizeHi, 32'h0000_FFFF);
      add_reg(base + NsL2pLo, 32'hFFFF_FFFF);
      add_reg(base + NsL2pHi, 32'h0000_00FF);
      add_reg(base + NsSlots, 32'h03FF_03FF);
      add_reg(base + NsFloors, 32'h01FF_01FF);
      add_reg(base + NsWeights, 32'h00FF_FFFF);
      add_reg(base + NsByteRate, 32'hFFFF_FFFF);
      add_reg(base + NsByteBurst, 32'hFFFF_FFFF);
      add_reg(base + NsCmdRate, 32'hFFFF_FFFF);
      add_reg(base + NsCmdBurst, 32'hFFFF_FFFF);
    end
    for (int dom = 0; dom < NumDomains; dom++) begin
      int base = CsrDom + DomStride * dom;
      add_reg(base + DomWeight, 32'hFFFF_FFFF);
      add_reg(base + DomMshr, 32'h0000_003F);
      add_reg(base + DomCtUnique, 32'h000F_FFFF);
      add_reg(base + DomCtDup, 32'h000F_FFFF);
      add_reg(base + DomCtWaited, 32'h000F_FFFF);
      add_reg(base + DomCtShare, 32'h0000_01FF, RegRw, 32'(CtShareReset));
      add_reg(base + DomCtEarly, 32'h0000_FFFF);
    end
  endfunction

  function automatic logic [31:0] model_value(int addr);
    return model.exists(addr) ? model[addr].value : 32'h0;
  endfunction

  // Configuration outputs as the register map documents them
  // Fetch stops while CSTS.CFS is set, which the CSTS checks below drive
  bit csts_cfs_expected = 0;

  task automatic check_config_outputs();
    glb_cfg_t expect_glb;
    logic [31:0] value;

    value = model_value(CsrGlbCtrl);
    expect_glb = '0;
    expect_glb.enable = value[0];
    expect_glb.stop_fetch = value[1] || csts_cfs_expected;
    expect_glb.arb_mode = arb_mode_e'(value[2]);
    expect_glb.arb_burst_log2 = value[6:4];
    expect_glb.mdts_log2 = value[11:8];
    value = model_value(CsrGlbWrr);
    expect_glb.wrr_high = value[7:0];
    expect_glb.wrr_medium = value[15:8];
    expect_glb.wrr_low = value[23:16];
    expect_glb.index_base = {model_value(CsrIndexBaseHi) [7:0], model_value(CsrIndexBaseLo)};
    expect_glb.index_log2_buckets = model_value(CsrIndexBuckets) [4:0];
    expect_glb.blk_table_base = {model_value(CsrBlkTableHi) [7:0], model_value(CsrBlkTableLo)};
    expect_glb.blk_count = {model_value(CsrBlkCountHi) [7:0], model_value(CsrBlkCountLo)};
    expect_glb.ring_base = {model_value(CsrRingBaseHi) [7:0], model_value(CsrRingBaseLo)};
    expect_glb.ring_entries = {model_value(CsrRingEntriesHi) [7:0], model_value(CsrRingEntriesLo)};
    value = model_value(CsrSlotPool);
    expect_glb.admin_reserve = value[9:0];
    expect_glb.shared_slots = value[25:16];
    value = model_value(CsrSharedPool);
    expect_glb.shared_tags = value[8:0];
    expect_glb.shared_bufs = value[24:16];
    if (glb_cfg !== expect_glb) fail($sformatf("glb_cfg %h, expected %h", glb_cfg, expect_glb));

    for (int ns = 0; ns < NumNs; ns++) begin
      int base = CsrNs + NsStride * ns;
      ns_cfg_t expect_ns;
      value = model_value(base + NsCtrl);
      expect_ns.enabled = value[0];
      expect_ns.lba_fmt = lba_fmt_e'(value[1]);
      expect_ns.dedup = value[2];
      expect_ns.verify = value[3];
      expect_ns.const_time = value[4];
      expect_ns.domain = value[11:8];
      expect_ns.size_lbas = {model_value(base + NsSizeHi) [15:0], model_value(base + NsSizeLo)};
      expect_ns.l2p_base = {model_value(base + NsL2pHi) [7:0], model_value(base + NsL2pLo)};
      value = model_value(base + NsSlots);
      expect_ns.slot_floor = value[9:0];
      expect_ns.slot_cap = value[25:16];
      value = model_value(base + NsFloors);
      expect_ns.tag_floor = value[8:0];
      expect_ns.buf_floor = value[24:16];
      value = model_value(base + NsWeights);
      expect_ns.dispatch_weight = value[7:0];
      expect_ns.sha_weight = value[15:8];
      expect_ns.backend_weight = value[23:16];
      if (ns_cfg[ns] !== expect_ns)
        fail($sformatf("ns_cfg[%0d] %h, expected %h", ns, ns_cfg[ns], expect_ns));
    end

    for (int dom = 0; dom < NumDomains; dom++) begin
      int base = CsrDom + DomStride * dom;
      dom_cfg_t expect_dom;
      value = model_value(base + DomWeight);
      expect_dom.sha_weight = value[7:0];
      expect_dom.backend_weight = value[15:8];
      expect_dom.backend_credits = value[23:16];
      expect_dom.way_mask = value[31:24];
      expect_dom.mshr_cap = model_value(base + DomMshr) [5:0];
      expect_dom.ct_seed_unique = model_value(base + DomCtUnique) [19:0];
      expect_dom.ct_seed_dup = model_value(base + DomCtDup) [19:0];
      expect_dom.ct_seed_waited = model_value(base + DomCtWaited) [19:0];
      expect_dom.ct_share = model_value(base + DomCtShare) [8:0];
      if (dom_cfg[dom] !== expect_dom) begin
        fail($sformatf("dom_cfg[%0d] %h, expected %h", dom, dom_cfg[dom], expect_dom));
      end
    end
  endtask

  task automatic check_all_registers(string when);
    logic [31:0] data;
    foreach (model[addr]) begin
      mgmt_read(16'(addr), data);
      if (data !== model[addr].value) begin
        fail($sformatf("%s: CSR %h reads %h, expected %h", when, addr, data, model[addr].value));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pulse monitors
  // ---------------------------------------------------------------------------

  doorbell_t sq_db_seen[$];
  doorbell_t cq_db_seen[$];
  tbl_wr_t tbl_wr_seen[$];
  int clean_seen = 0;
  int ring_load_seen = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (sq_db_valid) sq_db_seen.push_back(sq_db);
      if (cq_db_valid) cq_db_seen.push_back(cq_db);
      if (tbl_wr_valid) tbl_wr_seen.push_back(tbl_wr);
      if (clean_req) clean_seen++;
      if (ring_load_valid) begin
        ring_load_seen++;
        if (ring_load_head !== block_t'(64'h12_3456_789A) || ring_load_tail !== block_t'(64'hAB_CDEF_0123)) begin
          fail("ring load values");
        end
      end
    end
  end

  // sq_count answers its qid a cycle later
  always @(posedge clk) sq_count <= (SlotW + 1)'(int'(sq_count_qid) * 3 + 1);

  // ---------------------------------------------------------------------------
  // Register test
  // ---------------------------------------------------------------------------

  // Enable one pending event alone: the interrupt rises, and falls once the
  // event is cleared
  task automatic event_interrupt(int unsigned index, string name, inout logic [31:0] expect_events);
    mgmt_write(CsrEventEnable, 32'(1 << index));
    repeat (2) @(posedge clk);
    if (mgmt_irq !== 1'b1) fail($sformatf("no interrupt for %s", name));
    mgmt_write(CsrEvents, 32'(1 << index));
    expect_events &= ~32'(1 << index);
    repeat (2) @(posedge clk);
    if (mgmt_irq !== 1'b0) fail($sformatf("interrupt after %s was cleared", name));
  endtask

  task automatic run_regs();
    logic [31:0] data;
    int addrs[$];
    event_t pulse;
    logic [31:0] expect_events;

    build_model();
    check_all_registers("reset");
    check_config_outputs();

    // Random writes over the read-write registers
    foreach (model[addr]) addrs.push_back(addr);
    for (int i = 0; i < 600; i++) begin
      int addr = addrs[$urandom_range(0, addrs.size()-1)];
      logic [31:0] value = $urandom;
      mgmt_write(16'(addr), value);
      if (model[addr].access == RegRw) model[addr].value = value & model[addr].mask;
    end
    check_all_registers("after writes");
    check_config_outputs();

    // Writes to read-only and unmapped addresses change nothing
    mgmt_write(CsrId, 32'hFFFF_FFFF);
    mgmt_write(16'h0300, 32'hFFFF_FFFF);
    mgmt_read(16'h0300, data);
    if (data !== 0) fail("unmapped CSR reads nonzero");
    mgmt_read(CsrId, data);
    if (data !== CsrIdValue) fail("ID changed");
    mgmt_write(CsrBuild, ~BuildExpected);
    mgmt_read(CsrBuild, data);
    if (data !== BuildExpected) fail($sformatf("BUILD reads %h after a write", data));

    // Status, sq_count and firmware pulses
    {slots_idle, tasks_idle, dma_idle, cq_idle, sha_idle, backend_idle, cache_idle} = 7'h7F;
    clean_busy = 1'b1;
    mgmt_read(CsrStatus, data);
    if (data !== 32'h0000_7F03) fail($sformatf("STATUS %h with everything idle", data));
    cq_idle = 1'b0;
    clean_busy = 1'b0;
    mgmt_read(CsrStatus, data);
    if (data !== 32'h0000_7700) fail($sformatf("STATUS %h with cq busy", data));
    cq_idle = 1'b1;
    for (int q = 0; q < 129; q += 37) begin
      mgmt_write(CsrSqCountQid, q);
      model[CsrSqCountQid].value = q;
      mgmt_read(CsrSqCount, data);
      if (data !== 32'(q * 3 + 1)) fail($sformatf("SQ_COUNT %0d for qid %0d", data, q));
    end
    ring_head = block_t'(64'h55_0000_0001);
    ring_tail = block_t'(64'h66_8000_0002);
    mgmt_read(CsrRingHeadLo, data);
    if (data !== 32'h0000_0001) fail("ring head low");
    mgmt_read(CsrRingHeadHi, data);
    if (data !== 32'h55) fail("ring head high");
    mgmt_read(CsrRingTailLo, data);
    if (data !== 32'h8000_0002) fail("ring tail low");
    mgmt_read(CsrRingTailHi, data);
    if (data !== 32'h66) fail("ring tail high");
    mgmt_write(CsrRingLoadHeadLo, 32'h3456_789A);
    mgmt_write(CsrRingLoadHeadHi, 32'h12);
    mgmt_write(CsrRingLoadTailLo, 32'hCDEF_0123);
    mgmt_write(CsrRingLoadTailHi, 32'hAB);
    model[CsrRingLoadHeadLo].value = 32'h3456_789A;
    model[CsrRingLoadHeadHi].value = 32'h12;
    model[CsrRingLoadTailLo].value = 32'hCDEF_0123;
    model[CsrRingLoadTailHi].value = 32'hAB;
    mgmt_write(CsrRingLoad, 1);
    mgmt_write(CsrClean, 1);
    mgmt_write(CsrClean, 0);
    repeat (3) @(posedge clk);
    if (ring_load_seen != 1 || clean_seen != 1) fail("ring load or clean pulse count");

    // Events: sticky, write one to clear, and the interrupt mask
    mgmt_write(CsrEventEnable, 0);
    mgmt_write(CsrEvents, 32'hFFFF_FFFF);
    expect_events = 0;
    for (int i = 0; i < 6; i++) begin
      pulse = event_t'(6'(1 << i));
      @(posedge clk);
      #1;
      events = pulse;
      @(posedge clk);
      #1;
      events = '0;
      expect_events |= 32'(1 << i);
      mgmt_read(CsrEvents, data);
      if (data !== expect_events) fail($sformatf("EVENTS %h, expected %h", data, expect_events));
      if (mgmt_irq !== 1'b0) fail("interrupt with every event masked");
    end

    // An early release of a held result raises ct_early and counts for its domain
    @(posedge clk);
    #1;
    ct_early_valid  = 1'b1;
    ct_early_domain = dom_t'(3);
    @(posedge clk);
    #1;
    ct_early_valid = 1'b0;
    model[CsrDom+DomStride*3+DomCtEarly].value += 1;
    expect_events |= 32'(1 << EvtCtEarly);
    mgmt_read(CsrEvents, data);
    if (data !== expect_events) fail($sformatf("EVENTS %h, expected %h", data, expect_events));
    if (mgmt_irq !== 1'b0) fail("interrupt with every event masked");
    event_interrupt(EvtCtEarly, "ct_early", expect_events);
    event_interrupt(EvtTableFull, "table full", expect_events);
    mgmt_read(CsrEvents, data);
    if (data !== expect_events)
      fail($sformatf("EVENTS %h after clear, expected %h", data, expect_events));
    model[CsrEventEnable].value = 32'(1 << EvtTableFull);

    // CSTS: firmware's bits, and CFS set by a fatal event
    mgmt_write(CsrCsts, 32'h0000_0009);
    bar_read(BarCsts, data);
    if (data !== 32'h9) fail($sformatf("CSTS %h after firmware wrote 9", data));
    mgmt_write(CsrEvents, 32'hFFFF_FFFF);
    @(posedge clk);
    #1;
    events.dram_error = 1'b1;
    @(posedge clk);
    #1;
    events = '0;
    bar_read(BarCsts, data);
    if (data !== 32'hB) fail($sformatf("CSTS %h after a DRAM error", data));
    if (glb_cfg.stop_fetch !== 1'b1) fail("fetch not stopped while CSTS.CFS is set");
    mgmt_read(CsrGlbCtrl, data);
    if (data[1] !== model_value(CsrGlbCtrl) [1]) fail("GLB_CTRL.stop_fetch follows CSTS.CFS");
    csts_cfs_expected = 1;
    check_config_outputs();
    mgmt_write(CsrCsts, 32'h0);
    csts_cfs_expected = 0;
    @(posedge clk);
    #1;
    if (glb_cfg.stop_fetch !== model_value(CsrGlbCtrl) [1])
      fail("fetch still stopped after CFS cleared");

    // BAR0 registers
    bar_read(BarCapLo, data);
    if (data !== 32'h1401_FFFF) fail($sformatf("CAP low %h", data));
    bar_read(BarCapHi, data);
    if (data !== 32'h0000_0020) fail($sformatf("CAP high %h", data));
    bar_read(BarVs, data);
    if (data !== 32'h0002_0000) fail($sformatf("VS %h", data));
    bar_write(BarIntms, 32'hFFFF_FFFF);
    bar_write(BarIntmc, 32'hFFFF_FFFF);
    bar_read(BarIntms, data);
    if (data !== 0) fail("INTMS reads nonzero");
    bar_read(BarIntmc, data);
    if (data !== 0) fail("INTMC reads nonzero");
    bar_write(BarCc, 32'h0046_0001);
    bar_write(BarAqa, 32'h001F_001F);
    bar_write(BarAsqLo, 32'hABCD_1000);
    bar_write(BarAsqHi, 32'h0000_0012);
    bar_write(BarAcqLo, 32'hABCD_2000);
    bar_write(BarAcqHi, 32'h0000_0034);
    mgmt_read(CsrEvents, data);
    if (!data[EvtCcWritten]) fail("CC write not reported");
    mgmt_read(CsrCc, data);
    if (data !== 32'h0046_0001) fail($sformatf("CC reads %h at the CSR", data));
    bar_read(BarCc, data);
    if (data !== 32'h0046_0001) fail($sformatf("CC reads %h on BAR0", data));
    mgmt_read(CsrAqa, data);
    if (data !== 32'h001F_001F) fail("AQA");
    mgmt_read(CsrAsqLo, data);
    if (data !== 32'hABCD_1000) fail("ASQ low");
    mgmt_read(CsrAsqHi, data);
    if (data !== 32'h12) fail("ASQ high");
    mgmt_read(CsrAcqLo, data);
    if (data !== 32'hABCD_2000) fail("ACQ low");
    mgmt_read(CsrAcqHi, data);
    if (data !== 32'h34) fail("ACQ high");
    bar_read(16'h0040, data);
    if (data !== 0) fail("unmapped BAR0 reads nonzero");
    mgmt_write(CsrEvents, 32'hFFFF_FFFF);

    // Doorbells
    sq_db_seen.delete();
    cq_db_seen.delete();
    for (int i = 0; i < 200; i++) begin
      int q = $urandom_range(0, 140);
      bit cq_side = coin(50);
      logic [15:0] value = 16'($urandom);
      bar_write(16'(BarDoorbell + 8 * q + (cq_side ? 4 : 0)), {16'hFFFF, value});
      repeat (2) @(posedge clk);
      if (q < 129) begin
        doorbell_t got;
        if ((cq_side ? cq_db_seen.size() : sq_db_seen.size()) != 1 ||
            (cq_side ? sq_db_seen.size() : cq_db_seen.size()) != 0) begin
          fail($sformatf("doorbell %0d side %0d not decoded once", q, cq_side));
        end else begin
          got = cq_side ? cq_db_seen.pop_front() : sq_db_seen.pop_front();
          if (got.qid != qid_t'(q) || got.value != value)
            fail($sformatf("doorbell %0d decoded as %0d", q, got.qid));
        end
      end else if (sq_db_seen.size() != 0 || cq_db_seen.size() != 0) begin
        fail($sformatf("doorbell past the queues decoded (%0d)", q));
      end
      sq_db_seen.delete();
      cq_db_seen.delete();
    end

    // Table writes
    tbl_wr_seen.delete();
    for (int i = 0; i < 100; i++) begin
      int kind = $urandom_range(0, 2);
      int index = (kind == 2) ? $urandom_range(0, 15) : $urandom_range(0, 128);
      int word = (kind == 2) ? $urandom_range(0, 7) : $urandom_range(0, 3);
      logic [31:0] value = $urandom;
      int addr = (kind == 0) ? CsrSqTable + 16 * index + 4 * word :
          (kind == 1) ? CsrCqTable + 16 * index + 4 * word : CsrMidstate + 32 * index + 4 * word;
      mgmt_write(16'(addr), value);
      repeat (2) @(posedge clk);
      if (tbl_wr_seen.size() != 1) begin
        fail($sformatf("table write %h gave %0d pulses", addr, tbl_wr_seen.size()));
      end else begin
        tbl_wr_t got = tbl_wr_seen.pop_front();
        tbl_id_e id = (kind == 0) ? TblSq : (kind == 1) ? TblCq : TblMidstate;
        if (got.table_id != id || got.index != 8'(index) || got.word != 4'(word) || got.data != value) begin
          fail($sformatf("table write %h forwarded as %p", addr, got));
        end
      end
      tbl_wr_seen.delete();
    end
    mgmt_write(CsrSqTable + 16 * 129, 32'h1);
    repeat (2) @(posedge clk);
    if (tbl_wr_seen.size() != 0) fail("table write past the queues forwarded");

    // Statistics
    run_stats();

    check_all_registers("end");
    check_config_outputs();
  endtask

  // Seed writes and the pulses that restart the running means
  typedef struct {
    int domain;
    ct_class_e ct_class;
    int value;
  } seed_pulse_t;

  seed_pulse_t seed_pulses[$];

  always @(negedge clk) begin
    if (rst_n && ct_seed_valid) begin
      automatic int d = int'(ct_seed_domain);
      automatic
      int
      value = (ct_seed_class == CtUnique) ? int'(dom_cfg[d].ct_seed_unique) :
          (ct_seed_class == CtDuplicate) ? int'(dom_cfg[d].ct_seed_dup) :
          int'(dom_cfg[d].ct_seed_waited);
      seed_pulses.push_back('{d, ct_seed_class, value});
    end
  end

  task automatic run_seeds();
    reg_addr_t offsets[3] = '{DomCtUnique, DomCtDup, DomCtWaited};
    ct_class_e classes[3] = '{CtUnique, CtDuplicate, CtDupWaited};
    seed_pulses.delete();
    for (int round = 0; round < 24; round++) begin
      automatic int d = $urandom_range(0, NumDomains - 1);
      automatic int c = $urandom_range(0, 2);
      automatic int value = $urandom_range(0, 32'h000F_FFFF);
      mgmt_write(16'(CsrDom + DomStride * d + offsets[c]), 32'(value));
      model[CsrDom+DomStride*d+offsets[c]].value = 32'(value);
      repeat (2) @(posedge clk);
      if (seed_pulses.size() != 1) begin
        fail($sformatf("%0d seed pulses for one seed write", seed_pulses.size()));
      end else if (seed_pulses[0].domain != d || seed_pulses[0].ct_class != classes[c] ||
                   seed_pulses[0].value != value) begin
        fail(
            $sformatf(
            "seed pulse %p for domain %0d class %0d value %0d", seed_pulses[0], d, classes[c], value
            ));
      end
      seed_pulses.delete();
    end
    mgmt_write(16'(CsrDom + DomWeight), model_value(CsrDom + DomWeight));
    repeat (2) @(posedge clk);
    if (seed_pulses.size() != 0) fail("seed pulse for a weight write");
  endtask

  // Counters i < NumStats count the stat_t pulses, counter NumStats adds
  // held_cycles and the next counts early releases. Two are preloaded below
  // 2^32 and 2^48 to see the carries.
  task automatic run_stats();
    localparam int NumStats = $bits(stat_t);
    longint unsigned counts[NumStats + 2];
    int saturating_domain = $urandom_range(0, NumDomains - 1);
    longint unsigned preload_low = 64'h0000_0000_FFFF_FFF0;
    longint unsigned preload_wrap = 64'h0000_FFFF_FFFF_F000;
    int carry_counter = $urandom_range(0, NumStats - 1);
    logic [31:0] low;
    logic [31:0] high;

    run_seeds();
    foreach (counts[i]) counts[i] = 0;
    mgmt_write(16'(CsrStat + StatStride * carry_counter), preload_low[31:0]);
    mgmt_write(16'(CsrStat + StatStride * carry_counter + 4), preload_low[63:32]);
    mgmt_write(16'(CsrStat + StatStride * StatHeldCycles), preload_wrap[31:0]);
    mgmt_write(16'(CsrStat + StatStride * StatHeldCycles + 4), preload_wrap[63:32]);
    counts[carry_counter]  = preload_low;
    counts[StatHeldCycles] = preload_wrap;

    // The early count of one domain starts just below saturation
    mgmt_write(16'(CsrStat + StatStride * StatCtEarly), 32'h0);
    mgmt_write(16'(CsrStat + StatStride * StatCtEarly + 4), 32'h0);
    mgmt_write(16'(CsrDom + DomStride * saturating_domain + DomCtEarly), 32'h0000_FFFC);
    model[CsrDom+DomStride*saturating_domain+DomCtEarly].value = 32'h0000_FFFC;

    for (int cycle_index = 0; cycle_index < 500; cycle_index++) begin
      logic [NumStats-1:0] bits = NumStats'({$urandom, $urandom});
      logic [HeldW-1:0] held = ($urandom_range(0, 3) == 0) ? HeldW'($urandom) : '0;
      bit early = $urandom_range(0, 2) == 0;
      int domain = coin(25) ? saturating_domain : $urandom_range(0, NumDomains - 1);
      int early_addr = CsrDom + DomStride * domain + DomCtEarly;
      @(posedge clk);
      #1;
      stats = stat_t'(bits);
      held_cycles = held;
      ct_early_valid = early;
      ct_early_domain = dom_t'(domain);
      for (int i = 0; i < NumStats; i++) counts[i] += longint'(bits[i]);
      counts[StatHeldCycles] += longint'(held);
      counts[StatCtEarly] += longint'(early);
      if (early && model[early_addr].value != 32'h0000_FFFF) model[early_addr].value += 1;
    end
    @(posedge clk);
    #1;
    stats = '0;
    held_cycles = '0;
    ct_early_valid = 1'b0;
    if (model[CsrDom+DomStride*saturating_domain+DomCtEarly].value != 32'h0000_FFFF)
      fail("early count of the saturating domain was not driven to its limit");
    for (int dom = 0; dom < NumDomains; dom++) begin
      logic [31:0] data;
      mgmt_read(16'(CsrDom + DomStride * dom + DomCtEarly), data);
      if (data !== model[CsrDom+DomStride*dom+DomCtEarly].value) begin
        fail($sformatf(
             "DOM_CT_EARLY of domain %0d reads %h, expected %h",
             dom,
             data,
             model[CsrDom+DomStride*dom+DomCtEarly].value
             ));
      end
    end
    for (int i = 0; i <= NumStats + 1; i++) begin
      automatic longint unsigned expected = counts[i] & 64'h0000_FFFF_FFFF_FFFF;
      mgmt_read(16'(CsrStat + StatStride * i), low);
      mgmt_read(16'(CsrStat + StatStride * i + 4), high);
      if ({high, low} !== expected) begin
        fail($sformatf("statistic %0d reads %h_%h, expected %h", i, high, low, expected));
      end
    end
    if (counts[carry_counter] >> 32 == 0) fail("preloaded counter did not reach its carry");
    if (counts[StatHeldCycles] >> 48 == 0) fail("held cycles counter did not wrap");

    // Counter past the last one reads as zero
    mgmt_read(16'(CsrStat + StatStride * (NumStats + 2)), low);
    if (low !== 0) fail("statistic past the last counter reads nonzero");
    if (StatChunkHeld != 0 || StatCmdDone != NumStats - 1 || StatHeldCycles != NumStats ||
        StatCtEarly != NumStats + 1)
      fail("statistics indices out of step");
  endtask

  // ---------------------------------------------------------------------------
  // Doorbell throughput: one write accepted at least every two cycles
  // ---------------------------------------------------------------------------

  task automatic run_doorbell_rate();
    int start;
    int accepted = 0;
    ready_percent = 100;
    @(posedge clk);
    #1;
    start = cycle;
    s_bar_awvalid = 1'b1;
    s_bar_wvalid = 1'b1;
    while (accepted < 64) begin
      s_bar_awaddr = 16'(BarDoorbell + 8 * (accepted % 129));
      s_bar_wdata  = 32'(accepted);
      @(posedge clk);
      #1;
      if (s_bar_awready_seen) accepted++;
    end
    s_bar_awvalid = 1'b0;
    s_bar_wvalid  = 1'b0;
    if (int'(cycle) - start > 128)
      fail($sformatf("64 doorbells took %0d cycles", int'(cycle) - start));
    repeat (4) @(posedge clk);
    if (sq_db_seen.size() != 64)
      fail($sformatf("%0d of 64 back-to-back doorbells decoded", sq_db_seen.size()));
    sq_db_seen.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Token buckets
  // ---------------------------------------------------------------------------

  longint consumed_bytes[NumNs] = '{default: 0};
  longint consumed_cmds[NumNs] = '{default: 0};
  int active_ns[$];
  int violations = 0;

  // Dispatches only to eligible namespaces, as cbg_sq_fetch does
  task automatic dispatch_for(int cycles, int max_bytes);
    for (int i = 0; i < cycles; i++) begin
      int choices[$];
      @(posedge clk);
      #1;
      dispatch_valid = 1'b0;
      foreach (active_ns[k]) if (ns_eligible[active_ns[k]]) choices.push_back(active_ns[k]);
      if (choices.size() > 0 && coin(90)) begin
        int ns = choices[$urandom_range(0, choices.size()-1)];
        int bytes = 512 * $urandom_range(1, max_bytes / 512);
        dispatch_valid = 1'b1;
        dispatch.ns = ns_t'(ns);
        dispatch.bytes = 32'(bytes);
        consumed_bytes[ns] += bytes;
        consumed_cmds[ns]++;
      end
    end
    @(posedge clk);
    #1;
    dispatch_valid = 1'b0;
  endtask

  function automatic longint signed_level(logic [31:0] value);
    return longint'($signed(value));
  endfunction

  task automatic run_buckets();
    int byte_rate[NumNs];
    int byte_burst[NumNs];
    int cmd_rate[NumNs];
    int cmd_burst[NumNs];
    int start;
    int window;
    logic [31:0] data;

    active_ns = '{0, 5, 17, 31};
    foreach (active_ns[k]) begin
      int ns = active_ns[k];
      int base = CsrNs + NsStride * ns;
      // ns 0 is limited by bytes, ns 5 by commands, ns 17 by bytes under a
      // loose command bucket, and ns 31 not at all
      byte_rate[ns]  = (k == 1 || k == 3) ? 0 : 4096 * (k + 1) + 512 * $urandom_range(0, 7);
      byte_burst[ns] = 2 * byte_rate[ns] + 65536;
      cmd_rate[ns]   = (k == 1) ? 1 + $urandom_range(0, 2) : (k == 2) ? 200 : 0;
      cmd_burst[ns]  = 2 * cmd_rate[ns] + 4;
      mgmt_write(16'(base + NsByteRate), byte_rate[ns]);
      mgmt_write(16'(base + NsByteBurst), byte_burst[ns]);
      mgmt_write(16'(base + NsCmdRate), cmd_rate[ns]);
      mgmt_write(16'(base + NsCmdBurst), cmd_burst[ns]);
    end

    // The last writes reloaded every bucket to its burst
    foreach (active_ns[k]) begin
      consumed_bytes[active_ns[k]] = 0;
      consumed_cmds[active_ns[k]]  = 0;
    end
    start  = cycle;
    window = 40 * 256;
    dispatch_for(window, 65536);
    window = int'(cycle) - start;

    // Consumed = burst + refills - what is left, with the refill count one of two values
    foreach (active_ns[k]) begin
      int ns = active_ns[k];
      int base = CsrNs + NsStride * ns;
      longint byte_left;
      longint cmd_left;
      bit byte_ok = 0;
      bit cmd_ok = 0;
      mgmt_read(16'(base + NsByteTokens), data);
      byte_left = signed_level(data);
      mgmt_read(16'(base + NsCmdTokens), data);
      cmd_left = signed_level(data);
      for (int refills = window / 256 - 1; refills <= window / 256 + 2; refills++) begin
        if (byte_rate[ns] == 0 || consumed_bytes[ns] ==
            longint'(byte_burst[ns]) + longint'(refills) * byte_rate[ns] - byte_left)
          byte_ok = 1;
        if (cmd_rate[ns] == 0 ||
            consumed_cmds[ns] == longint'(cmd_burst[ns]) + longint'(refills) * cmd_rate[ns] - cmd_left ||
            (byte_rate[ns] != 0 &&
             consumed_cmds[ns] <= longint'(cmd_burst[ns]) + longint'(refills) * cmd_rate[ns] - cmd_left)) begin
          cmd_ok = 1;
        end
      end
      if (byte_rate[ns] == 0 && byte_left != byte_burst[ns])
        fail($sformatf("unlimited ns %0d byte bucket moved", ns));
      if (cmd_rate[ns] == 0 && cmd_left != cmd_burst[ns])
        fail($sformatf("unlimited ns %0d command bucket moved", ns));
      if (!byte_ok) begin
        fail($sformatf(
             "ns %0d took %0d bytes in %0d cycles, rate %0d burst %0d, %0d left",
             ns,
             consumed_bytes[ns],
             window,
             byte_rate[ns],
             byte_burst[ns],
             byte_left
             ));
      end
      if (!cmd_ok) begin
        fail($sformatf(
             "ns %0d took %0d commands in %0d cycles, rate %0d burst %0d, %0d left",
             ns,
             consumed_cmds[ns],
             window,
             cmd_rate[ns],
             cmd_burst[ns],
             cmd_left
             ));
      end
      $display("ns %0d: %0d bytes (rate %0d), %0d commands (rate %0d) in %0d cycles", ns,
               consumed_bytes[ns], byte_rate[ns], consumed_cmds[ns], cmd_rate[ns], window);
    end

    // Eligibility matches the levels once they are steady
    foreach (active_ns[k]) begin
      int ns = active_ns[k];
      int base = CsrNs + NsStride * ns;
      longint byte_before;
      longint byte_after;
      longint cmd_level;
      bit eligible;
      mgmt_read(16'(base + NsByteTokens), data);
      byte_before = signed_level(data);
      mgmt_read(16'(base + NsCmdTokens), data);
      cmd_level = signed_level(data);
      eligible  = ns_eligible[ns];
      mgmt_read(16'(base + NsByteTokens), data);
      byte_after = signed_level(data);
      if (byte_before == byte_after &&
          eligible != ((byte_rate[ns] == 0 || byte_after > 0) && (cmd_rate[ns] == 0 || cmd_level > 0))) begin
        fail($sformatf(
             "ns %0d eligible %0b with %0d bytes and %0d commands",
             ns,
             eligible,
             byte_after,
             cmd_level
             ));
      end
    end

    // A namespace without rates is always eligible
    if (!ns_eligible[1]) fail("unlimited namespace not eligible");
  endtask

  // A bucket below zero gets a lower rate and burst, written back to back,
  // while the other namespaces sit at the new burst
  task automatic run_burst_lowered();
    localparam int Rate = 8192;
    localparam int Burst = 24576;
    localparam int FastRate = 36864;
    localparam int FastBurst = 65536;
    localparam int SlowRate = 4096;
    localparam int Charges = 24;
    localparam int ChargeBytes = 4096;
    int base;
    int charged;
    longint level;
    longint gained;
    logic [31:0] data;

    for (int ns = 0; ns < 4; ns++) begin
      base = CsrNs + NsStride * ns;
      mgmt_write(16'(base + NsByteRate), Rate);
      mgmt_write(16'(base + NsByteBurst), Burst);
    end
    base = CsrNs + NsStride * 1;
    mgmt_write(16'(base + NsByteRate), FastRate);
    mgmt_write(16'(base + NsByteBurst), FastBurst);

    // Charge namespace 1 below zero. A refill that lands among the charges
    // can leave it above, so we charge more until it is below.
    charged = 0;
    level   = 0;
    while (charged < Charges || level >= 0) begin
      if (charged >= 4 * Charges) begin
        fail($sformatf("namespace 1 still at %0d bytes after %0d charges", level, charged));
        break;
      end
      repeat ((charged < Charges) ? Charges : 4) begin
        @(posedge clk);
        #1;
        dispatch_valid = 1'b1;
        dispatch.ns = ns_t'(1);
        dispatch.bytes = 32'(ChargeBytes);
        charged++;
      end
      @(posedge clk);
      #1;
      dispatch_valid = 1'b0;
      mgmt_read(16'(base + NsByteTokens), data);
      level = signed_level(data);
    end
    $display("burst_lowered: namespace 1 at %0d bytes after %0d charges of %0d bytes", level,
             charged, ChargeBytes);

    mgmt_write(16'(base + NsByteRate), SlowRate);
    mgmt_write(16'(base + NsByteBurst), Burst);

    // The writes reloaded the bucket to its new burst, and refills keep it there
    for (int period = 0; period < 3; period++) begin
      repeat (256) @(posedge clk);
      for (int ns = 0; ns < 4; ns++) begin
        mgmt_read(16'(CsrNs + NsStride * ns + NsByteTokens), data);
        if (signed_level(data) != Burst) begin
          fail($sformatf(
               "namespace %0d at %0d bytes, not its burst of %0d", ns, signed_level(data), Burst));
        end
        if (!ns_eligible[ns]) fail($sformatf("namespace %0d not eligible at its burst", ns));
      end
    end

    // Charges and refills at the new rate
    repeat (8) begin
      @(posedge clk);
      #1;
      dispatch_valid = 1'b1;
      dispatch.ns = ns_t'(1);
      dispatch.bytes = 32'(ChargeBytes);
    end
    @(posedge clk);
    #1;
    dispatch_valid = 1'b0;
    mgmt_read(16'(base + NsByteTokens), data);
    level = signed_level(data);
    if (level != Burst - 8 * ChargeBytes && level != Burst - 8 * ChargeBytes + SlowRate)
      fail($sformatf("namespace 1 at %0d bytes after 8 charges from its burst", level));
    repeat (3 * 256) @(posedge clk);
    mgmt_read(16'(base + NsByteTokens), data);
    gained = signed_level(data) - level;
    if (gained < 3 * SlowRate || gained > 4 * SlowRate)
      fail($sformatf("namespace 1 gained %0d bytes in three refill periods", gained));
  endtask

  // ---------------------------------------------------------------------------
  // Mailbox
  // ---------------------------------------------------------------------------

  int read_line_q = 0;
  bit admin_sqe_taken = 0;
  admin_sqe_t sqe_sent[$];
  admin_cpl_t cpl_seen[$];
  logic [511:0] admin_buffer[64];
  int line_writes = 0;

  initial begin : chunk_buffer_model
    int pending[$];
    cb_rd_ready = 1'b0;
    cb_wr_ready = 1'b0;
    cb_rd_rsp_valid = 1'b0;
    cb_rd_rsp = '0;
    forever begin
      @(posedge clk);
      #1;
      cb_rd_rsp_valid = 1'b0;
      if (pending.size() > 0 && pending[0] <= int'(cycle)) begin
        void'(pending.pop_front());
        cb_rd_rsp_valid = 1'b1;
        cb_rd_rsp.data  = admin_buffer[read_line_q];
      end
      cb_rd_ready = coin(50);
      cb_wr_ready = coin(50);
      @(negedge clk);
      if (cb_rd_valid && cb_rd_ready) begin
        if (cb_rd.buf_id != buf_id_t'(Cfg.NumBufs - 1))
          fail("line read outside the reserved buffer");
        read_line_q = int'(cb_rd.line);
        pending.push_back(int'(cycle) + 3);
      end
      if (cb_wr_valid && cb_wr_ready) begin
        if (cb_wr.buf_id != buf_id_t'(Cfg.NumBufs - 1))
          fail("line write outside the reserved buffer");
        admin_buffer[cb_wr.line] = cb_wr.data;
        line_writes++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && admin_cpl_valid && admin_cpl_ready) cpl_seen.push_back(admin_cpl);
  end

  always @(posedge clk) begin
    #1;
    admin_cpl_ready = coin(40);
  end

  task automatic run_mailbox();
    logic [31:0] data;
    int sqes = 40;

    mgmt_write(CsrEventEnable, 32'(1 << EvtSqePending));

    // Admin SQEs: the producer runs ahead of firmware and fills the queue
    fork
      begin
        for (int i = 0; i < sqes; i++) begin
          admin_sqe_t entry;
          entry.slot = slot_t'($urandom);
          for (int word = 0; word < 16; word++) entry.sqe[32*word+:32] = $urandom;
          @(posedge clk);
          #1;
          admin_sqe_valid = 1'b1;
          admin_sqe = entry;
          do @(posedge clk); while (!admin_sqe_taken);
          #1;
          admin_sqe_valid = 1'b0;
          sqe_sent.push_back(entry);
        end
      end
      begin
        repeat (100) @(posedge clk);
        if (admin_sqe_ready) fail("SQE queue still ready with sixteen entries held");
        for (int i = 0; i < sqes; i++) begin
          admin_sqe_t expect_sqe;
          do mgmt_read(CsrMboxStatus, data); while (!data[0]);
          if (!mgmt_irq) fail("no interrupt with an SQE pending");
          wait (sqe_sent.size() > 0);
          expect_sqe = sqe_sent.pop_front();
          mgmt_read(CsrSqeSlot, data);
          if (data !== 32'(expect_sqe.slot)) fail($sformatf("SQE %0d slot %0d", i, data));
          for (int word = 0; word < 16; word++) begin
            mgmt_read(16'(CsrSqeDword + 4 * word), data);
            if (data !== expect_sqe.sqe[32*word+:32]) fail($sformatf("SQE %0d dword %0d", i, word));
          end
          mgmt_write(CsrSqePop, 1);
        end
      end
    join
    mgmt_read(CsrMboxStatus, data);
    if (data[0]) fail("SQE still pending after all were read");
    repeat (2) @(posedge clk);
    if (mgmt_irq) fail("interrupt with no SQE pending");

    // Admin completions
    for (int i = 0; i < 12; i++) begin
      admin_cpl_t expect_cpl;
      expect_cpl.slot = slot_t'($urandom);
      expect_cpl.dw0 = $urandom;
      expect_cpl.status = status_t'($urandom);
      expect_cpl.discard = 1'($urandom);
      mgmt_write(CsrCplSlot, 32'(expect_cpl.slot));
      mgmt_write(CsrCplDw0, expect_cpl.dw0);
      mgmt_write(CsrCplStatus, 32'(expect_cpl.status));
      mgmt_write(CsrCplDiscard, 32'(expect_cpl.discard));
      do mgmt_read(CsrMboxStatus, data); while (data[15]);
      mgmt_write(CsrCplPush, 1);
      wait (cpl_seen.size() > 0);
      if (cpl_seen.pop_front() != expect_cpl) fail($sformatf("admin completion %0d differs", i));
    end

    // Staging line to the reserved buffer and back
    for (int i = 0; i < 8; i++) begin
      int line = $urandom_range(0, 63);
      logic [511:0] pattern;
      for (int word = 0; word < 16; word++) begin
        pattern[32*word+:32] = $urandom;
        mgmt_write(16'(CsrLineDword + 4 * word), pattern[32*word+:32]);
      end
      mgmt_write(CsrLineWrite, line);
      do mgmt_read(CsrMboxStatus, data); while (data[16]);
      if (admin_buffer[line] !== pattern) fail($sformatf("line %0d written wrong", line));
      for (int word = 0; word < 16; word++) mgmt_write(16'(CsrLineDword + 4 * word), 32'h0);
      mgmt_write(CsrLineRead, line);
      do mgmt_read(CsrMboxStatus, data); while (data[16]);
      for (int word = 0; word < 16; word++) begin
        mgmt_read(16'(CsrLineDword + 4 * word), data);
        if (data !== pattern[32*word+:32])
          fail($sformatf("line %0d dword %0d read back %h", line, word, data));
      end
    end

    // Admin DMA request and its response
    mgmt_write(CsrDmaPrp1Lo, 32'h1234_5000);
    mgmt_write(CsrDmaPrp1Hi, 32'h0000_0077);
    mgmt_write(CsrDmaPrp2Lo, 32'h9999_A000);
    mgmt_write(CsrDmaPrp2Hi, 32'h0000_0088);
    mgmt_write(CsrDmaCtrl, 32'h0001_1000);
    mgmt_write(CsrEvents, 32'hFFFF_FFFF);
    fork
      mgmt_write(CsrDmaStart, 1);
      begin
        do @(negedge clk); while (!(admin_dma_valid && admin_dma_ready));
        if (admin_dma_req.prp1 != 64'h77_1234_5000 || admin_dma_req.prp2 != 64'h88_9999_A000 ||
            admin_dma_req.length != 13'h1000 || !admin_dma_req.to_host ||
            admin_dma_req.buf_id != buf_id_t'(Cfg.NumBufs - 1)) begin
          fail("admin DMA request fields");
        end
      end
    join
    mgmt_read(CsrDmaStatus, data);
    if (data[1:0] !== 2'b01) fail($sformatf("DMA status %h while busy", data));
    repeat (20) @(posedge clk);
    #1;
    admin_dma_rsp_valid  = 1'b1;
    admin_dma_rsp.status = StsDataTransferError;
    @(posedge clk);
    #1;
    admin_dma_rsp_valid = 1'b0;
    mgmt_read(CsrDmaStatus, data);
    if (data !== {5'b0, StsDataTransferError, 16'h0002})
      fail($sformatf("DMA status %h when done", data));
    mgmt_read(CsrEvents, data);
    if (!data[EvtDmaDone]) fail("DMA done event missing");
  endtask

  always @(negedge clk) admin_sqe_taken = admin_sqe_valid && admin_sqe_ready;

  always @(posedge clk) begin
    #1;
    admin_dma_ready = coin(30);
  end

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic, then an access in the first cycle after it
  // ---------------------------------------------------------------------------

  task automatic run_reset();
    logic [31:0] data;
    for (int i = 0; i < 50; i++)
      mgmt_write(16'(CsrNs + NsStride * $urandom_range(0, 31)), $urandom);
    fork
      begin
        mgmt_write(CsrGlbCtrl, 32'h1);
      end
      begin
        repeat ($urandom_range(0, 2)) @(posedge clk);
        #2;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    s_mgmt_awvalid = 1'b0;
    s_mgmt_wvalid  = 1'b0;
    s_mgmt_arvalid = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    if (s_mgmt_bvalid || s_mgmt_rvalid || tbl_wr_valid || ns_eligible != 0)
      fail("outputs after reset");

    // Read in the first cycle out of reset
    s_mgmt_arvalid = 1'b1;
    s_mgmt_araddr  = CsrGlbCtrl;
    // The slave opens at the first clock edge after reset at the latest
    @(negedge clk);
    if (!s_mgmt_arready) @(negedge clk);
    if (!s_mgmt_arready) fail("read from the first cycle after reset not accepted by the second");
    @(posedge clk);
    #1;
    s_mgmt_arvalid = 1'b0;
    while (!s_mgmt_r_seen) @(posedge clk);
    if (s_mgmt_r_data !== 0) fail("GLB_CTRL not reset");
    if (glb_cfg.enable !== 1'b0) fail("glb_cfg.enable not reset");
    build_model();
    check_all_registers("after reset");
    check_config_outputs();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin : watchdog
    #(10 * 1_000_000);
    $fatal(1, "watchdog: simulation ran past 1,000,000 cycles");
  end

  initial begin : main
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    {s_bar_awvalid, s_bar_wvalid, s_bar_arvalid, s_mgmt_awvalid, s_mgmt_wvalid, s_mgmt_arvalid} = '0;
    {s_bar_awaddr, s_bar_araddr, s_mgmt_awaddr, s_mgmt_araddr} = '0;
    {s_bar_wdata, s_mgmt_wdata} = '0;
    s_bar_wstrb = 4'hF;
    s_mgmt_wstrb = 4'hF;
    admin_sqe_valid = 1'b0;
    admin_sqe = '0;
    admin_dma_rsp_valid = 1'b0;
    admin_dma_rsp = '0;
    dispatch_valid = 1'b0;
    dispatch = '0;
    {slots_idle, tasks_idle, dma_idle, cq_idle, sha_idle, backend_idle, cache_idle} = '0;
    clean_busy = 1'b0;
    ring_head = '0;
    ring_tail = '0;
    events = '0;
    stats = '0;
    held_cycles = '0;
    ct_early_valid = 1'b0;
    ct_early_domain = '0;

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    ready_percent = 60;

    case (test_name)
      "regs": run_regs();
      "doorbell_rate": run_doorbell_rate();
      "buckets": run_buckets();
      "burst_lowered": run_burst_lowered();
      "mailbox": run_mailbox();
      "reset": run_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
