// Controller registers, management CSR, mailbox, token buckets and statistics.
// BAR0 and the token buckets sit in their own modules. This one decodes the
// management CSR into the configuration outputs and the table write pulses,
// runs the admin mailbox for firmware, and counts every event and statistics
// pulse. Management reads take two cycles and writes take effect in one.
module cbg_qos
  import cbg_pkg::*;
  import cbg_regs_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type doorbell_t = cbg_pkg::doorbell_t,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t,
    parameter type admin_sqe_t = cbg_pkg::admin_sqe_t,
    parameter type admin_cpl_t = cbg_pkg::admin_cpl_t,
    parameter type admin_dma_req_t = cbg_pkg::admin_dma_req_t,
    parameter type admin_dma_rsp_t = cbg_pkg::admin_dma_rsp_t,
    parameter type dispatch_t = cbg_pkg::dispatch_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t
) (
    input logic clk,
    input logic rst_n,
    input logic s_bar_awvalid,
    output logic s_bar_awready,
    input logic [15:0] s_bar_awaddr,
    input logic s_bar_wvalid,
    output logic s_bar_wready,
    input logic [31:0] s_bar_wdata,
    input logic [3:0] s_bar_wstrb,
    output logic s_bar_bvalid,
    input logic s_bar_bready,
    output logic [1:0] s_bar_bresp,
    input logic s_bar_arvalid,
    output logic s_bar_arready,
    input logic [15:0] s_bar_araddr,
    output logic s_bar_rvalid,
    input logic s_bar_rready,
    output logic [31:0] s_bar_rdata,
    output logic [1:0] s_bar_rresp,
    input logic s_mgmt_awvalid,
    output logic s_mgmt_awready,
    input logic [15:0] s_mgmt_awaddr,
    input logic s_mgmt_wvalid,
    output logic s_mgmt_wready,
    input logic [31:0] s_mgmt_wdata,
    input logic [3:0] s_mgmt_wstrb,
    output logic s_mgmt_bvalid,
    input logic s_mgmt_bready,
    output logic [1:0] s_mgmt_bresp,
    input logic s_mgmt_arvalid,
    output logic s_mgmt_arready,
    input logic [15:0] s_mgmt_araddr,
    output logic s_mgmt_rvalid,
    input logic s_mgmt_rready,
    output logic [31:0] s_mgmt_rdata,
    output logic [1:0] s_mgmt_rresp,
    output logic mgmt_irq,
    output logic sq_db_valid,
    output doorbell_t sq_db,
    output logic cq_db_valid,
    output doorbell_t cq_db,
    output logic tbl_wr_valid,
    output tbl_wr_t tbl_wr,
    output glb_cfg_t glb_cfg,
    output ns_cfg_t ns_cfg[Cfg.NumNs],
    output dom_cfg_t dom_cfg[Cfg.NumDomains],
    output logic ct_seed_valid,
    output dom_t ct_seed_domain,
    output ct_class_e ct_seed_class,
    input logic admin_sqe_valid,
    output logic admin_sqe_ready,
    input admin_sqe_t admin_sqe,
    output logic admin_cpl_valid,
    input logic admin_cpl_ready,
    output admin_cpl_t admin_cpl,
    output logic admin_dma_valid,
    input logic admin_dma_ready,
    output admin_dma_req_t admin_dma_req,
    input logic admin_dma_rsp_valid,
    input admin_dma_rsp_t admin_dma_rsp,
    output logic cb_rd_valid,
    input logic cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input logic cb_rd_rsp_valid,
    input cb_rd_rsp_t cb_rd_rsp,
    output logic cb_wr_valid,
    input logic cb_wr_ready,
    output cb_wr_req_t cb_wr,
    input logic dispatch_valid,
    input dispatch_t dispatch,
    output logic [Cfg.NumNs-1:0] ns_eligible,
    output qid_t sq_count_qid,
    input logic [SlotW:0] sq_count,
    input logic slots_idle,
    input logic tasks_idle,
    input logic dma_idle,
    input logic cq_idle,
    input logic sha_idle,
    input logic backend_idle,
    input logic cache_idle,
    output logic clean_req,
    input logic clean_busy,
    output logic ring_load_valid,
    output block_t ring_load_head,
    output block_t ring_load_tail,
    input block_t ring_head,
    input block_t ring_tail,
    input event_t events,
    input stat_t stats,
    input logic [HeldW-1:0] held_cycles,
    input logic ct_early_valid,
    input dom_t ct_early_domain
);

  // Counter i counts bit i of stat_t, and the two after them add up
  // held_cycles and count early releases
  localparam int unsigned NumStats = $bits(stat_t);
  localparam int unsigned HeldCounter = NumStats;
  localparam int unsigned EarlyCounter = NumStats + 1;
  localparam int unsigned NumCounters = NumStats + 2;
  localparam int unsigned EarlyCountW = 16;
  localparam int unsigned CounterIndexW = 4;
  localparam int unsigned StatW = 48;
  localparam logic [31:0] BuildValue = build_value(
      Cfg.Sgl != 0, BuildEnginesW'(Cfg.NumEngines), BuildTagsW'(Cfg.NumTags)
  );

  // Byte strobes are ignored because firmware and host write whole dwords
  logic unused_strobes;
  assign unused_strobes = ^s_mgmt_wstrb;

  // ---------------------------------------------------------------------------
  // BAR0
  // ---------------------------------------------------------------------------

  logic        cc_written;
  logic [31:0] cc;
  logic [31:0] aqa;
  logic [63:0] asq;
  logic [63:0] acq;
  logic        csts_rdy;
  logic        csts_cfs;
  logic [ 1:0] csts_shst;
  logic [31:0] csts;

  assign csts = {28'b0, csts_shst, csts_cfs, csts_rdy};

  cbg_qos_bar #(
      .Cfg(Cfg),
      .doorbell_t(doorbell_t)
  ) u_bar (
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
      .sq_db_valid(sq_db_valid),
      .sq_db(sq_db),
      .cq_db_valid(cq_db_valid),
      .cq_db(cq_db),
      .cc_written(cc_written),
      .cc(cc),
      .csts(csts),
      .aqa(aqa),
      .asq(asq),
      .acq(acq)
  );

  // ---------------------------------------------------------------------------
  // Management write and read handshakes
  // ---------------------------------------------------------------------------

  logic        write_fire;
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic        read_fire;
  logic        read_pending;
  logic [15:0] read_addr;
  logic [31:0] read_data;

  logic        active;

  cbg_port_open u_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (active)
  );

  assign s_mgmt_awready = active && s_mgmt_awvalid && s_mgmt_wvalid &&
      (!s_mgmt_bvalid || s_mgmt_bready);
  assign s_mgmt_wready = s_mgmt_awready;
  assign write_fire = s_mgmt_awready;
  assign write_addr = s_mgmt_awaddr;
  assign write_data = s_mgmt_wdata;
  assign s_mgmt_bresp = 2'b00;
  assign s_mgmt_rresp = 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_mgmt_bvalid <= 1'b0;
    else if (write_fire) s_mgmt_bvalid <= 1'b1;
    else if (s_mgmt_bready) s_mgmt_bvalid <= 1'b0;
  end

  assign s_mgmt_arready = active && !read_pending && (!s_mgmt_rvalid || s_mgmt_rready);
  assign read_fire = s_mgmt_arvalid && s_mgmt_arready;

  // Region decode of the write address
  logic       write_ns;
  logic       write_dom;
  logic       write_midstate;
  logic       write_sq;
  logic       write_cq;
  logic [4:0] write_ns_index;
  logic [3:0] write_dom_index;
  logic [7:0] write_queue;
  logic [5:0] write_ns_reg;
  logic [4:0] write_dom_reg;

  assign write_ns = write_fire && (write_addr[15:11] == CsrNs[15:11]);
  assign write_dom = write_fire && (write_addr[15:9] == CsrDom[15:9]);
  assign write_midstate = write_fire && (write_addr[15:9] == CsrMidstate[15:9]);
  assign write_sq = write_fire && (write_addr[15:12] == CsrSqTable[15:12]);
  assign write_cq = write_fire && (write_addr[15:12] == CsrCqTable[15:12]);
  assign write_ns_index = write_addr[10:6];
  assign write_dom_index = write_addr[8:5];
  assign write_queue = write_addr[11:4];
  assign write_ns_reg = write_addr[5:0];
  assign write_dom_reg = write_addr[4:0];

  // ---------------------------------------------------------------------------
  // Global configuration and controls
  // ---------------------------------------------------------------------------

  logic     [EventBits-1:0] event_flags;
  logic     [EventBits-1:0] event_enable;
  logic                     sqe_pending;
  logic                     dma_done_set;
  glb_cfg_t                 glb_setting;

  // Fetch also stops while CSTS.CFS is set. GLB_CTRL reads back firmware's bit.
  always_comb begin
    glb_cfg = glb_setting;
    glb_cfg.stop_fetch = glb_setting.stop_fetch || csts_cfs;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_setting <= '0;
      sq_count_qid <= '0;
      clean_req <= 1'b0;
      ring_load_valid <= 1'b0;
      ring_load_head <= '0;
      ring_load_tail <= '0;
      event_enable <= '0;
      csts_rdy <= 1'b0;
      csts_shst <= '0;
    end else begin
      clean_req <= write_fire && (write_addr == CsrClean) && write_data[0];
      ring_load_valid <= write_fire && (write_addr == CsrRingLoad) && write_data[0];
      if (write_fire) begin
        case (write_addr)
          CsrGlbCtrl: begin
            glb_setting.enable <= write_data[0];
            glb_setting.stop_fetch <= write_data[1];
            glb_setting.arb_mode <= arb_mode_e'(write_data[2]);
            glb_setting.arb_burst_log2 <= write_data[6:4];
            glb_setting.mdts_log2 <= write_data[11:8];
          end
          CsrGlbWrr: begin
            glb_setting.wrr_high <= write_data[7:0];
            glb_setting.wrr_medium <= write_data[15:8];
            glb_setting.wrr_low <= write_data[23:16];
          end
          CsrIndexBaseLo: glb_setting.index_base[31:0] <= write_data;
          CsrIndexBaseHi: glb_setting.index_base[DramAddrW-1:32] <= write_data[DramAddrW-33:0];
          CsrIndexBuckets: glb_setting.index_log2_buckets <= write_data[4:0];
          CsrBlkTableLo: glb_setting.blk_table_base[31:0] <= write_data;
          CsrBlkTableHi: glb_setting.blk_table_base[DramAddrW-1:32] <= write_data[DramAddrW-33:0];
          CsrBlkCountLo: glb_setting.blk_count[31:0] <= write_data;
          CsrBlkCountHi: glb_setting.blk_count[BlockW-1:32] <= write_data[BlockW-33:0];
          CsrRingBaseLo: glb_setting.ring_base[31:0] <= write_data;
          CsrRingBaseHi: glb_setting.ring_base[DramAddrW-1:32] <= write_data[DramAddrW-33:0];
          CsrRingEntriesLo: glb_setting.ring_entries[31:0] <= write_data;
          CsrRingEntriesHi: glb_setting.ring_entries[BlockW-1:32] <= write_data[BlockW-33:0];
          CsrSlotPool: begin
            glb_setting.admin_reserve <= write_data[SlotW-1:0];
            glb_setting.shared_slots  <= write_data[16+:SlotW];
          end
          CsrSharedPool: begin
            glb_setting.shared_tags <= write_data[TagW:0];
            glb_setting.shared_bufs <= write_data[16+:BufW+1];
          end
          CsrSqCountQid: sq_count_qid <= write_data[QidW-1:0];
          CsrRingLoadHeadLo: ring_load_head[31:0] <= write_data;
          CsrRingLoadHeadHi: ring_load_head[BlockW-1:32] <= write_data[BlockW-33:0];
          CsrRingLoadTailLo: ring_load_tail[31:0] <= write_data;
          CsrRingLoadTailHi: ring_load_tail[BlockW-1:32] <= write_data[BlockW-33:0];
          CsrEventEnable: event_enable <= write_data[EventBits-1:0];
          CsrCsts: begin
            csts_rdy  <= write_data[0];
            csts_shst <= write_data[3:2];
          end
          default: ;
        endcase
      end
    end
  end

  // CFS is firmware's, but a fatal event sets it too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) csts_cfs <= 1'b0;
    else if (events.fetch_error || events.cqe_error || events.dram_error) csts_cfs <= 1'b1;
    else if (write_fire && write_addr == CsrCsts) csts_cfs <= write_data[1];
  end

  // Events and interrupt
  logic [EventBits-1:0] event_set;

  assign event_set = {ct_early_valid, 1'b0, dma_done_set, cc_written, events};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_flags <= '0;
      mgmt_irq <= 1'b0;
    end else begin
      if (write_fire && write_addr == CsrEvents) begin
        event_flags <= (event_flags & ~write_data[EventBits-1:0]) | event_set;
      end else begin
        event_flags <= event_flags | event_set;
      end
      mgmt_irq <= ((event_flags | (EventBits'(sqe_pending) << EvtSqePending)) & event_enable) != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Namespace and domain tables
  // ---------------------------------------------------------------------------

  logic [31:0] byte_rate[Cfg.NumNs];
  logic [31:0] byte_burst[Cfg.NumNs];
  logic [31:0] cmd_rate[Cfg.NumNs];
  logic [31:0] cmd_burst[Cfg.NumNs];
  logic [31:0] byte_level[Cfg.NumNs];
  logic [31:0] cmd_level[Cfg.NumNs];
  logic [Cfg.NumNs-1:0] bucket_reload;

  for (genvar ns = 0; ns < Cfg.NumNs; ns++) begin : g_ns
    logic hit;

    assign hit = write_ns && (32'(write_ns_index) == ns);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ns_cfg[ns] <= '0;
        byte_rate[ns] <= '0;
        byte_burst[ns] <= '0;
        cmd_rate[ns] <= '0;
        cmd_burst[ns] <= '0;
        bucket_reload[ns] <= 1'b0;
      end else begin
        bucket_reload[ns] <= hit && (write_ns_reg >= NsByteRate[5:0]) &&
            (write_ns_reg <= NsCmdBurst[5:0]);
        if (hit) begin
          case (write_ns_reg)
            NsCtrl[5:0]: begin
              ns_cfg[ns].enabled <= write_data[0];
              ns_cfg[ns].lba_fmt <= lba_fmt_e'(write_data[1]);
              ns_cfg[ns].dedup <= write_data[2];
              ns_cfg[ns].verify <= write_data[3];
              ns_cfg[ns].const_time <= write_data[4];
              ns_cfg[ns].domain <= write_data[8+:DomW];
            end
            NsSizeLo[5:0]: ns_cfg[ns].size_lbas[31:0] <= write_data;
            NsSizeHi[5:0]: ns_cfg[ns].size_lbas[47:32] <= write_data[15:0];
            NsL2pLo[5:0]: ns_cfg[ns].l2p_base[31:0] <= write_data;
            NsL2pHi[5:0]: ns_cfg[ns].l2p_base[DramAddrW-1:32] <= write_data[DramAddrW-33:0];
            NsSlots[5:0]: begin
              ns_cfg[ns].slot_floor <= write_data[SlotW-1:0];
              ns_cfg[ns].slot_cap   <= write_data[16+:SlotW];
            end
            NsFloors[5:0]: begin
              ns_cfg[ns].tag_floor <= write_data[TagW:0];
              ns_cfg[ns].buf_floor <= write_data[16+:BufW+1];
            end
            NsWeights[5:0]: begin
              ns_cfg[ns].dispatch_weight <= write_data[7:0];
              ns_cfg[ns].sha_weight <= write_data[15:8];
              ns_cfg[ns].backend_weight <= write_data[23:16];
            end
            NsByteRate[5:0]: byte_rate[ns] <= write_data;
            NsByteBurst[5:0]: byte_burst[ns] <= write_data;
            NsCmdRate[5:0]: cmd_rate[ns] <= write_data;
            NsCmdBurst[5:0]: cmd_burst[ns] <= write_data;
            default: ;
          endcase
        end
      end
    end
  end

  logic [EarlyCountW-1:0] early_count[Cfg.NumDomains];

  for (genvar dom = 0; dom < Cfg.NumDomains; dom++) begin : g_dom
    logic hit;

    assign hit = write_dom && (32'(write_dom_index) == dom);

    // Shares reset to an even split of the constant-time store
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dom_cfg[dom] <= '0;
        dom_cfg[dom].ct_share <= (TagW + 1)'(Cfg.NumTags / Cfg.NumDomains);
      end else if (hit) begin
        case (write_dom_reg)
          DomWeight[4:0]: begin
            dom_cfg[dom].sha_weight <= write_data[7:0];
            dom_cfg[dom].backend_weight <= write_data[15:8];
            dom_cfg[dom].backend_credits <= write_data[23:16];
            dom_cfg[dom].way_mask <= write_data[31:24];
          end
          DomMshr[4:0]: dom_cfg[dom].mshr_cap <= write_data[5:0];
          DomCtUnique[4:0]: dom_cfg[dom].ct_seed_unique <= write_data[SpanW-1:0];
          DomCtDup[4:0]: dom_cfg[dom].ct_seed_dup <= write_data[SpanW-1:0];
          DomCtWaited[4:0]: dom_cfg[dom].ct_seed_waited <= write_data[SpanW-1:0];
          DomCtShare[4:0]: dom_cfg[dom].ct_share <= write_data[TagW:0];
          default: ;
        endcase
      end
    end

    // Early releases of the domain, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        early_count[dom] <= '0;
      end else if (hit && write_dom_reg == DomCtEarly[4:0]) begin
        early_count[dom] <= write_data[EarlyCountW-1:0];
      end else if (ct_early_valid && 32'(ct_early_domain) == dom && early_count[dom] != '1) begin
        early_count[dom] <= early_count[dom] + EarlyCountW'(1);
      end
    end
  end

  // A seed write restarts its running mean in cbg_cq_post
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_seed_valid  <= 1'b0;
      ct_seed_domain <= '0;
      ct_seed_class  <= CtNone;
    end else begin
      ct_seed_valid <= write_dom && 32'(write_dom_index) < Cfg.NumDomains &&
          (write_dom_reg == DomCtUnique[4:0] || write_dom_reg == DomCtDup[4:0] ||
           write_dom_reg == DomCtWaited[4:0]);
      ct_seed_domain <= dom_t'(write_dom_index);
      ct_seed_class <= (write_dom_reg == DomCtUnique[4:0]) ? CtUnique :
          (write_dom_reg == DomCtDup[4:0]) ? CtDuplicate : CtDupWaited;
    end
  end

  cbg_qos_buckets #(
      .Cfg(Cfg),
      .dispatch_t(dispatch_t)
  ) u_buckets (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch_valid(dispatch_valid),
      .dispatch(dispatch),
      .byte_rate(byte_rate),
      .byte_burst(byte_burst),
      .cmd_rate(cmd_rate),
      .cmd_burst(cmd_burst),
      .reload(bucket_reload),
      .byte_level(byte_level),
      .cmd_level(cmd_level),
      .ns_eligible(ns_eligible)
  );

  // ---------------------------------------------------------------------------
  // Queue and midstate table writes
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_wr_valid <= 1'b0;
      tbl_wr <= '0;
    end else begin
      tbl_wr_valid <= ((write_sq || write_cq) && 32'(write_queue) < Cfg.NumQueues) ||
          (write_midstate && 32'(write_dom_index) < Cfg.NumDomains);
      if (write_sq || write_cq) begin
        tbl_wr.table_id <= write_sq ? TblSq : TblCq;
        tbl_wr.index <= write_queue;
        tbl_wr.word <= {2'b0, write_addr[3:2]};
        tbl_wr.data <= write_data;
      end else if (write_midstate) begin
        tbl_wr.table_id <= TblMidstate;
        tbl_wr.index <= {4'b0, write_dom_index};
        tbl_wr.word <= {1'b0, write_addr[4:2]};
        tbl_wr.data <= write_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mailbox
  // ---------------------------------------------------------------------------

  logic [31:0] mailbox_read_data;

  cbg_qos_mailbox #(
      .Cfg(Cfg),
      .admin_sqe_t(admin_sqe_t),
      .admin_cpl_t(admin_cpl_t),
      .admin_dma_req_t(admin_dma_req_t),
      .admin_dma_rsp_t(admin_dma_rsp_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .cb_wr_req_t(cb_wr_req_t)
  ) u_mailbox (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(write_fire),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_addr(read_addr),
      .read_data(mailbox_read_data),
      .sqe_pending(sqe_pending),
      .dma_done_set(dma_done_set),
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
      .cb_wr(cb_wr)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  // The counter array is padded to a power of two, so that no read passes
  // its end; the padding entries are constants.
  logic [        StatW-1:0] stat_count       [1 << CounterIndexW];
  logic [             15:0] stat_high;
  logic                     write_stat;
  logic [CounterIndexW-1:0] write_stat_index;

  assign write_stat = write_fire && (write_addr[15:7] == CsrStat[15:7]);
  assign write_stat_index = write_addr[6:3];

  // Firmware may clear or preload a counter, and its write wins over a count
  for (genvar stat = 0; stat < (1 << CounterIndexW); stat++) begin : g_stat
    if (stat < NumCounters) begin : g_used
      logic [StatW-1:0] increment;

      if (stat == HeldCounter) begin : g_held
        assign increment = StatW'(held_cycles);
      end else if (stat == EarlyCounter) begin : g_early
        assign increment = StatW'(ct_early_valid);
      end else begin : g_pulse
        assign increment = StatW'(stats[stat]);
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stat_count[stat] <= '0;
        end else if (write_stat && 32'(write_stat_index) == stat) begin
          if (write_addr[2]) stat_count[stat][StatW-1:32] <= write_data[StatW-33:0];
          else stat_count[stat][31:0] <= write_data;
        end else begin
          stat_count[stat] <= stat_count[stat] + increment;
        end
      end
    end else begin : g_unused
      assign stat_count[stat] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  logic     [4:0] read_ns_index;
  logic     [3:0] read_dom_index;
  logic     [3:0] read_stat_index;
  logic           read_stat_low;
  ns_cfg_t        read_ns;
  dom_cfg_t       read_dom;
  logic     [6:0] idle_bits;

  assign read_ns_index = read_addr[10:6];
  assign read_dom_index = read_addr[8:5];
  assign read_stat_index = read_addr[6:3];
  assign read_ns = ns_cfg[read_ns_index];
  assign read_dom = dom_cfg[read_dom_index];
  assign idle_bits = {
    cache_idle, backend_idle, sha_idle, cq_idle, dma_idle, tasks_idle, slots_idle
  };
  assign read_stat_low = (read_addr[15:7] == CsrStat[15:7]) && !read_addr[2] &&
      (32'(read_stat_index) < NumCounters);

  always_comb begin
    read_data = '0;
    if (read_addr[15:11] == CsrNs[15:11]) begin
      if (32'(read_ns_index) < Cfg.NumNs) begin
        case (read_addr[5:0])
          NsCtrl[5:0]:
          read_data = {
            20'b0,
            read_ns.domain,
            3'b0,
            read_ns.const_time,
            read_ns.verify,
            read_ns.dedup,
            read_ns.lba_fmt,
            read_ns.enabled
          };
          NsSizeLo[5:0]: read_data = read_ns.size_lbas[31:0];
          NsSizeHi[5:0]: read_data = 32'(read_ns.size_lbas[47:32]);
          NsL2pLo[5:0]: read_data = read_ns.l2p_base[31:0];
          NsL2pHi[5:0]: read_data = 32'(read_ns.l2p_base[DramAddrW-1:32]);
          NsSlots[5:0]: read_data = {6'b0, read_ns.slot_cap, 6'b0, read_ns.slot_floor};
          NsFloors[5:0]: read_data = {7'b0, read_ns.buf_floor, 7'b0, read_ns.tag_floor};
          NsWeights[5:0]:
          read_data = {8'b0, read_ns.backend_weight, read_ns.sha_weight, read_ns.dispatch_weight};
          NsByteRate[5:0]: read_data = byte_rate[read_ns_index];
          NsByteBurst[5:0]: read_data = byte_burst[read_ns_index];
          NsCmdRate[5:0]: read_data = cmd_rate[read_ns_index];
          NsCmdBurst[5:0]: read_data = cmd_burst[read_ns_index];
          NsByteTokens[5:0]: read_data = byte_level[read_ns_index];
          NsCmdTokens[5:0]: read_data = cmd_level[read_ns_index];
          default: ;
        endcase
      end
    end else if (read_addr[15:9] == CsrDom[15:9]) begin
      if (32'(read_dom_index) < Cfg.NumDomains) begin
        case (read_addr[4:0])
          DomWeight[4:0]:
          read_data = {
            read_dom.way_mask,
            read_dom.backend_credits,
            read_dom.backend_weight,
            read_dom.sha_weight
          };
          DomMshr[4:0]: read_data = 32'(read_dom.mshr_cap);
          DomCtUnique[4:0]: read_data = 32'(read_dom.ct_seed_unique);
          DomCtDup[4:0]: read_data = 32'(read_dom.ct_seed_dup);
          DomCtWaited[4:0]: read_data = 32'(read_dom.ct_seed_waited);
          DomCtShare[4:0]: read_data = 32'(read_dom.ct_share);
          DomCtEarly[4:0]: read_data = 32'(early_count[read_dom_index]);
          default: ;
        endcase
      end
    end else if (read_addr[15:7] == CsrStat[15:7]) begin
      if (32'(read_stat_index) < NumCounters) begin
        read_data = read_addr[2] ? 32'(stat_high) : stat_count[read_stat_index][31:0];
      end
    end else if (read_addr[15:8] == CsrMboxStatus[15:8]) begin
      read_data = mailbox_read_data;
    end else begin
      case (read_addr)
        CsrId: read_data = CsrIdValue;
        CsrVersion: read_data = CsrVersionValue;
        CsrSizes0: read_data = {16'(Cfg.NumSlots), 16'(Cfg.NumQueues)};
        CsrSizes1: read_data = {16'(Cfg.NumBufs), 8'(Cfg.NumDomains), 8'(Cfg.NumNs)};
        CsrBuild: read_data = BuildValue;
        CsrGlbCtrl:
        read_data = {
          20'b0,
          glb_setting.mdts_log2,
          1'b0,
          glb_setting.arb_burst_log2,
          1'b0,
          glb_setting.arb_mode,
          glb_setting.stop_fetch,
          glb_setting.enable
        };
        CsrGlbWrr:
        read_data = {8'b0, glb_setting.wrr_low, glb_setting.wrr_medium, glb_setting.wrr_high};
        CsrIndexBaseLo: read_data = glb_setting.index_base[31:0];
        CsrIndexBaseHi: read_data = 32'(glb_setting.index_base[DramAddrW-1:32]);
        CsrIndexBuckets: read_data = 32'(glb_setting.index_log2_buckets);
        CsrBlkTableLo: read_data = glb_setting.blk_table_base[31:0];
        CsrBlkTableHi: read_data = 32'(glb_setting.blk_table_base[DramAddrW-1:32]);
        CsrBlkCountLo: read_data = glb_setting.blk_count[31:0];
        CsrBlkCountHi: read_data = 32'(glb_setting.blk_count[BlockW-1:32]);
        CsrRingBaseLo: read_data = glb_setting.ring_base[31:0];
        CsrRingBaseHi: read_data = 32'(glb_setting.ring_base[DramAddrW-1:32]);
        CsrRingEntriesLo: read_data = glb_setting.ring_entries[31:0];
        CsrRingEntriesHi: read_data = 32'(glb_setting.ring_entries[BlockW-1:32]);
        CsrSlotPool: read_data = {6'b0, glb_setting.shared_slots, 6'b0, glb_setting.admin_reserve};
        CsrSharedPool: read_data = {7'b0, glb_setting.shared_bufs, 7'b0, glb_setting.shared_tags};
        CsrStatus: read_data = {17'b0, idle_bits, 6'b0, clean_busy, &idle_bits};
        CsrSqCountQid: read_data = 32'(sq_count_qid);
        CsrSqCount: read_data = 32'(sq_count);
        CsrRingHeadLo: read_data = ring_head[31:0];
        CsrRingHeadHi: read_data = 32'(ring_head[BlockW-1:32]);
        CsrRingTailLo: read_data = ring_tail[31:0];
        CsrRingTailHi: read_data = 32'(ring_tail[BlockW-1:32]);
        CsrRingLoadHeadLo: read_data = ring_load_head[31:0];
        CsrRingLoadHeadHi: read_data = 32'(ring_load_head[BlockW-1:32]);
        CsrRingLoadTailLo: read_data = ring_load_tail[31:0];
        CsrRingLoadTailHi: read_data = 32'(ring_load_tail[BlockW-1:32]);
        CsrEvents: read_data = 32'(event_flags) | (32'(sqe_pending) << EvtSqePending);
        CsrEventEnable: read_data = 32'(event_enable);
        CsrCc: read_data = cc;
        CsrCsts: read_data = csts;
        CsrAqa: read_data = aqa;
        CsrAsqLo: read_data = asq[31:0];
        CsrAsqHi: read_data = asq[63:32];
        CsrAcqLo: read_data = acq[31:0];
        CsrAcqHi: read_data = acq[63:32];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_addr <= '0;
      s_mgmt_rvalid <= 1'b0;
      s_mgmt_rdata <= '0;
      stat_high <= '0;
    end else begin
      if (read_fire) begin
        read_pending <= 1'b1;
        read_addr <= s_mgmt_araddr;
      end else if (read_pending) begin
        read_pending <= 1'b0;
      end

      if (read_pending) begin
        s_mgmt_rvalid <= 1'b1;
        s_mgmt_rdata  <= read_data;
        if (read_stat_low) stat_high <= stat_count[read_stat_index][StatW-1:32];
      end else if (s_mgmt_rready) begin
        s_mgmt_rvalid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Management response channels
  assert property (@(posedge clk) disable iff (!rst_n) s_mgmt_bvalid && !s_mgmt_bready |=> s_mgmt_bvalid)
  else $error("B dropped before bready");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mgmt_rvalid && !s_mgmt_rready |=> s_mgmt_rvalid && $stable(
      s_mgmt_rdata
  ))
  else $error("R changed before rready");

  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_valid |-> tbl_wr.word < 4'd8)
  else $error("table word out of range");

  // Early counts stop at their limit
  for (genvar dom = 0; dom < Cfg.NumDomains; dom++) begin : g_early_check
    assert property (@(posedge clk) disable iff (!rst_n)
        early_count[dom] == '1 &&
        !(write_dom && 32'(write_dom_index) == dom && write_dom_reg == DomCtEarly[4:0]) |=>
        early_count[dom] == '1)
    else $error("early count wrapped");
  end
`endif

endmodule
