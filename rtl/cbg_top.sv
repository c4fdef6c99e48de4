// Coburg-NVMe I/O command and data path.
// Host commands are fetched by cbg_sq_fetch, split into 4 KiB chunk tasks by
// cbg_prp_dma and sequenced by cbg_inflight through hashing, the fingerprint
// index, the block maps and the flash back end; cbg_cq_post returns the
// completions. All metadata lives in card DRAM behind cbg_meta_cache.

module cbg_top
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull
) (
    input logic clk,
    input logic rst_n,

    // BAR0 AXI4-Lite slave
    input  logic        s_bar_awvalid,
    output logic        s_bar_awready,
    input  logic [15:0] s_bar_awaddr,
    input  logic        s_bar_wvalid,
    output logic        s_bar_wready,
    input  logic [31:0] s_bar_wdata,
    input  logic [ 3:0] s_bar_wstrb,
    output logic        s_bar_bvalid,
    input  logic        s_bar_bready,
    output logic [ 1:0] s_bar_bresp,
    input  logic        s_bar_arvalid,
    output logic        s_bar_arready,
    input  logic [15:0] s_bar_araddr,
    output logic        s_bar_rvalid,
    input  logic        s_bar_rready,
    output logic [31:0] s_bar_rdata,
    output logic [ 1:0] s_bar_rresp,

    // Host DMA AXI4 master
    output logic                 m_host_awvalid,
    input  logic                 m_host_awready,
    output logic [  HostIdW-1:0] m_host_awid,
    output logic [HostAddrW-1:0] m_host_awaddr,
    output logic [          7:0] m_host_awlen,
    output logic [          2:0] m_host_awsize,
    output logic [          1:0] m_host_awburst,
    output logic                 m_host_wvalid,
    input  logic                 m_host_wready,
    output logic [    LineW-1:0] m_host_wdata,
    output logic [LineBytes-1:0] m_host_wstrb,
    output logic                 m_host_wlast,
    input  logic                 m_host_bvalid,
    output logic                 m_host_bready,
    input  logic [  HostIdW-1:0] m_host_bid,
    input  logic [          1:0] m_host_bresp,
    output logic                 m_host_arvalid,
    input  logic                 m_host_arready,
    output logic [  HostIdW-1:0] m_host_arid,
    output logic [HostAddrW-1:0] m_host_araddr,
    output logic [          7:0] m_host_arlen,
    output logic [          2:0] m_host_arsize,
    output logic [          1:0] m_host_arburst,
    input  logic                 m_host_rvalid,
    output logic                 m_host_rready,
    input  logic [  HostIdW-1:0] m_host_rid,
    input  logic [    LineW-1:0] m_host_rdata,
    input  logic [          1:0] m_host_rresp,
    input  logic                 m_host_rlast,

    // MSI-X vector requests
    output logic               msix_valid,
    input  logic               msix_ready,
    output logic [VectorW-1:0] msix_vector,

    // Card DRAM AXI4 master
    output logic                   m_dram_awvalid,
    input  logic                   m_dram_awready,
    output logic [Cfg.DramIdW-1:0] m_dram_awid,
    output logic [  DramAddrW-1:0] m_dram_awaddr,
    output logic [            7:0] m_dram_awlen,
    output logic [            2:0] m_dram_awsize,
    output logic [            1:0] m_dram_awburst,
    output logic                   m_dram_wvalid,
    input  logic                   m_dram_wready,
    output logic [  DramDataW-1:0] m_dram_wdata,
    output logic [DramDataW/8-1:0] m_dram_wstrb,
    output logic                   m_dram_wlast,
    input  logic                   m_dram_bvalid,
    output logic                   m_dram_bready,
    input  logic [Cfg.DramIdW-1:0] m_dram_bid,
    input  logic [            1:0] m_dram_bresp,
    output logic                   m_dram_arvalid,
    input  logic                   m_dram_arready,
    output logic [Cfg.DramIdW-1:0] m_dram_arid,
    output logic [  DramAddrW-1:0] m_dram_araddr,
    output logic [            7:0] m_dram_arlen,
    output logic [            2:0] m_dram_arsize,
    output logic [            1:0] m_dram_arburst,
    input  logic                   m_dram_rvalid,
    output logic                   m_dram_rready,
    input  logic [Cfg.DramIdW-1:0] m_dram_rid,
    input  logic [  DramDataW-1:0] m_dram_rdata,
    input  logic [            1:0] m_dram_rresp,
    input  logic                   m_dram_rlast,

    // Flash back end: command and completion queues
    output logic              flash_cmd_valid,
    input  logic              flash_cmd_ready,
    output logic [       7:0] flash_cmd_tag,
    output logic [       1:0] flash_cmd_op,
    output logic              flash_cmd_fua,
    output logic [  DomW-1:0] flash_cmd_domain,
    output logic [BlockW-1:0] flash_cmd_block,
    input  logic              flash_cpl_valid,
    output logic              flash_cpl_ready,
    input  logic [       7:0] flash_cpl_tag,
    input  logic [       1:0] flash_cpl_status,

    // Flash back end: write data out and read data in (AXI4-Stream)
    output logic             flash_wr_tvalid,
    input  logic             flash_wr_tready,
    output logic [LineW-1:0] flash_wr_tdata,
    output logic             flash_wr_tlast,
    output logic [      7:0] flash_wr_tid,
    input  logic             flash_rd_tvalid,
    output logic             flash_rd_tready,
    input  logic [LineW-1:0] flash_rd_tdata,
    input  logic             flash_rd_tlast,
    input  logic [      7:0] flash_rd_tid,

    // Management processor AXI4-Lite slave and mailbox interrupt
    input  logic        s_mgmt_awvalid,
    output logic        s_mgmt_awready,
    input  logic [15:0] s_mgmt_awaddr,
    input  logic        s_mgmt_wvalid,
    output logic        s_mgmt_wready,
    input  logic [31:0] s_mgmt_wdata,
    input  logic [ 3:0] s_mgmt_wstrb,
    output logic        s_mgmt_bvalid,
    input  logic        s_mgmt_bready,
    output logic [ 1:0] s_mgmt_bresp,
    input  logic        s_mgmt_arvalid,
    output logic        s_mgmt_arready,
    input  logic [15:0] s_mgmt_araddr,
    output logic        s_mgmt_rvalid,
    input  logic        s_mgmt_rready,
    output logic [31:0] s_mgmt_rdata,
    output logic [ 1:0] s_mgmt_rresp,
    output logic        mgmt_irq
);

  // ---------------------------------------------------------------------------
  // Configuration and control from cbg_qos
  // ---------------------------------------------------------------------------

  glb_cfg_t glb_cfg;
  ns_cfg_t ns_cfg[Cfg.NumNs];
  dom_cfg_t dom_cfg[Cfg.NumDomains];
  logic ct_seed_valid;
  dom_t ct_seed_domain;
  ct_class_e ct_seed_class;
  logic [HeldW-1:0] held_cycles;
  logic ct_early_valid;
  dom_t ct_early_domain;

  logic tbl_wr_valid;
  tbl_wr_t tbl_wr;

  logic sq_db_valid;
  doorbell_t sq_db;
  logic cq_db_valid;
  doorbell_t cq_db;

  logic [Cfg.NumNs-1:0] ns_eligible;
  logic dispatch_valid;
  dispatch_t dispatch;

  qid_t sq_count_qid;
  logic [SlotW:0] sq_count;

  logic slots_idle;
  logic tasks_idle;
  logic dma_idle;
  logic cq_idle;
  logic sha_idle;
  logic backend_idle;
  logic cache_idle;

  logic clean_req;
  logic clean_busy;

  logic ring_load_valid;
  block_t ring_load_head;
  block_t ring_load_tail;
  block_t ring_head;
  block_t ring_tail;

  event_t sq_fetch_events;
  event_t cq_post_events;
  event_t cache_events;
  event_t index_events;
  event_t all_events;

  stat_t inflight_stats;
  stat_t backend_stats;
  stat_t cq_post_stats;
  stat_t all_stats;

  assign all_events = sq_fetch_events | cq_post_events | cache_events | index_events;
  assign all_stats  = inflight_stats | backend_stats | cq_post_stats;

  // ---------------------------------------------------------------------------
  // Command path
  // ---------------------------------------------------------------------------

  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic [Cfg.NumNs-1:0] cmd_ns_ready;

  logic cmd_open_valid;
  logic cmd_open_ready;
  cmd_open_t cmd_open;

  logic cmd_split_valid;
  logic cmd_split_ready;
  cmd_split_t cmd_split;

  logic slot_free_valid;
  slot_free_t slot_free;
  logic cq_consumed_valid;
  cq_consumed_t cq_consumed;
  qptr_t sq_head[Cfg.NumQueues];

  logic admin_sqe_valid;
  logic admin_sqe_ready;
  admin_sqe_t admin_sqe;
  logic admin_cpl_valid;
  logic admin_cpl_ready;
  admin_cpl_t admin_cpl;
  logic admin_dma_valid;
  logic admin_dma_ready;
  admin_dma_req_t admin_dma_req;
  logic admin_dma_rsp_valid;
  admin_dma_rsp_t admin_dma_rsp;

  // ---------------------------------------------------------------------------
  // Task creation and the sequencer's servers
  // ---------------------------------------------------------------------------

  logic [Cfg.NumNs-1:0] tag_ns_ok;
  logic tag_alloc_valid;
  ns_t tag_alloc_ns;
  logic tag_alloc_ready;
  tag_t tag_alloc_tag;

  logic [Cfg.NumNs-1:0] buf_ns_ok;
  logic buf_alloc_valid;
  ns_t buf_alloc_ns;
  logic buf_alloc_ready;
  buf_id_t buf_alloc_id;

  logic task_new_valid;
  logic task_new_ready;
  task_new_t task_new;

  logic task_done_valid;
  logic task_done_ready;
  task_done_t task_done;

  logic buf_ref_valid;
  buf_ref_t buf_ref;
  logic seq_buf_ref_valid;
  buf_ref_t seq_buf_ref;
  logic dma_buf_ref_valid;
  logic dma_buf_ref_ready;
  buf_ref_t dma_buf_ref;
  logic [Cfg.NumBufs-1:0] buf_nonzero;

  logic dma_req_valid;
  logic dma_req_ready;
  dma_req_t dma_req;
  logic dma_rsp_valid;
  logic dma_rsp_ready;
  dma_rsp_t dma_rsp;

  logic sha_req_valid;
  logic sha_req_ready;
  sha_req_t sha_req;
  logic sha_rsp_valid;
  logic sha_rsp_ready;
  sha_rsp_t sha_rsp;

  logic idx_req_valid;
  logic idx_req_ready;
  idx_req_t idx_req;
  logic idx_rsp_valid;
  logic idx_rsp_ready;
  idx_rsp_t idx_rsp;

  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  logic map_rsp_ready;
  map_rsp_t map_rsp;

  logic be_req_valid;
  logic be_req_ready;
  be_req_t be_req;
  logic be_rsp_valid;
  logic be_rsp_ready;
  be_rsp_t be_rsp;

  // ---------------------------------------------------------------------------
  // Chunk buffer client ports
  // ---------------------------------------------------------------------------

  logic cb_wr_valid[CbNumWr];
  logic cb_wr_ready[CbNumWr];
  cb_wr_req_t cb_wr[CbNumWr];

  logic cb_rd_valid[CbNumRd];
  logic cb_rd_ready[CbNumRd];
  cb_rd_req_t cb_rd[CbNumRd];
  logic cb_rd_rsp_valid[CbNumRd];
  cb_rd_rsp_t cb_rd_rsp[CbNumRd];

  // ---------------------------------------------------------------------------
  // Metadata cache client ports
  // ---------------------------------------------------------------------------

  logic mc_req_valid[McNumClients];
  logic mc_req_ready[McNumClients];
  mc_req_t mc_req[McNumClients];
  logic mc_rsp_valid[McNumClients];
  logic mc_rsp_ready[McNumClients];
  mc_rsp_t mc_rsp[McNumClients];

  // ---------------------------------------------------------------------------
  // Host AXI clients
  // ---------------------------------------------------------------------------

  logic fetch_ar_valid;
  logic fetch_ar_ready;
  haxi_ar_t fetch_ar;
  logic fetch_r_valid;
  logic fetch_r_ready;
  haxi_r_t fetch_r;

  // The lowest read bound holds one whole 4 KiB burst, and the bound runs
  // this many beats above the host's measured read latency
  localparam int unsigned HostBurstBeats = 4096 / LineBytes;
  localparam int unsigned HostReadSlack = 32;

  logic dma_ar_valid;
  logic dma_ar_ready;
  haxi_ar_t dma_ar;
  logic [$clog2(Cfg.HostReadBeats+1)-1:0] dma_ar_room;
  logic dma_r_valid;
  logic dma_r_ready;
  haxi_r_t dma_r;
  logic dma_aw_valid;
  logic dma_aw_ready;
  haxi_aw_t dma_aw;
  logic dma_w_valid;
  logic dma_w_ready;
  haxi_w_t dma_w;
  logic dma_b_valid;
  logic dma_b_ready;
  haxi_b_t dma_b;

  logic cqe_aw_valid;
  logic cqe_aw_ready;
  haxi_aw_t cqe_aw;
  logic cqe_w_valid;
  logic cqe_w_ready;
  haxi_w_t cqe_w;
  logic cqe_b_valid;
  logic cqe_b_ready;
  haxi_b_t cqe_b;

  haxi_ar_t host_ar;
  haxi_r_t host_r;
  haxi_aw_t host_aw;
  haxi_w_t host_w;
  haxi_b_t host_b;

  // ---------------------------------------------------------------------------
  // Card DRAM and flash channels
  // ---------------------------------------------------------------------------

  daxi_ar_t dram_ar;
  daxi_r_t dram_r;
  daxi_aw_t dram_aw;
  daxi_w_t dram_w;
  daxi_b_t dram_b;

  flash_cmd_t flash_cmd;
  flash_cpl_t flash_cpl;
  fdata_t flash_wr;
  fdata_t flash_rd;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  cbg_qos #(
      .Cfg(Cfg),
      .doorbell_t(doorbell_t),
      .tbl_wr_t(tbl_wr_t),
      .admin_sqe_t(admin_sqe_t),
      .admin_cpl_t(admin_cpl_t),
      .admin_dma_req_t(admin_dma_req_t),
      .admin_dma_rsp_t(admin_dma_rsp_t),
      .dispatch_t(dispatch_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .cb_wr_req_t(cb_wr_req_t)
  ) u_qos (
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
      .cb_rd_valid(cb_rd_valid[CbRdCsr]),
      .cb_rd_ready(cb_rd_ready[CbRdCsr]),
      .cb_rd(cb_rd[CbRdCsr]),
      .cb_rd_rsp_valid(cb_rd_rsp_valid[CbRdCsr]),
      .cb_rd_rsp(cb_rd_rsp[CbRdCsr]),
      .cb_wr_valid(cb_wr_valid[CbWrCsr]),
      .cb_wr_ready(cb_wr_ready[CbWrCsr]),
      .cb_wr(cb_wr[CbWrCsr]),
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
      .events(all_events),
      .stats(all_stats),
      .held_cycles(held_cycles),
      .ct_early_valid(ct_early_valid),
      .ct_early_domain(ct_early_domain)
  );

  cbg_sq_fetch #(
      .Cfg(Cfg),
      .doorbell_t(doorbell_t),
      .tbl_wr_t(tbl_wr_t),
      .haxi_ar_t(haxi_ar_t),
      .haxi_r_t(haxi_r_t),
      .cmd_t(cmd_t),
      .cmd_open_t(cmd_open_t),
      .admin_sqe_t(admin_sqe_t),
      .slot_free_t(slot_free_t),
      .cq_consumed_t(cq_consumed_t),
      .dispatch_t(dispatch_t)
  ) u_sq_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .ns_cfg(ns_cfg),
      .sq_db_valid(sq_db_valid),
      .sq_db(sq_db),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .host_ar_valid(fetch_ar_valid),
      .host_ar_ready(fetch_ar_ready),
      .host_ar(fetch_ar),
      .host_r_valid(fetch_r_valid),
      .host_r_ready(fetch_r_ready),
      .host_r(fetch_r),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cmd_ns_ready(cmd_ns_ready),
      .cmd_open_valid(cmd_open_valid),
      .cmd_open_ready(cmd_open_ready),
      .cmd_open(cmd_open),
      .admin_sqe_valid(admin_sqe_valid),
      .admin_sqe_ready(admin_sqe_ready),
      .admin_sqe(admin_sqe),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .cq_consumed_valid(cq_consumed_valid),
      .cq_consumed(cq_consumed),
      .ns_eligible(ns_eligible),
      .dispatch_valid(dispatch_valid),
      .dispatch(dispatch),
      .sq_head(sq_head),
      .sq_count_qid(sq_count_qid),
      .sq_count(sq_count),
      .slots_idle(slots_idle),
      .events(sq_fetch_events)
  );

  cbg_prp_dma #(
      .Cfg(Cfg),
      .cmd_t(cmd_t),
      .cmd_split_t(cmd_split_t),
      .task_new_t(task_new_t),
      .dma_req_t(dma_req_t),
      .dma_rsp_t(dma_rsp_t),
      .haxi_ar_t(haxi_ar_t),
      .haxi_r_t(haxi_r_t),
      .haxi_aw_t(haxi_aw_t),
      .haxi_w_t(haxi_w_t),
      .haxi_b_t(haxi_b_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .cb_wr_req_t(cb_wr_req_t),
      .admin_dma_req_t(admin_dma_req_t),
      .admin_dma_rsp_t(admin_dma_rsp_t),
      .buf_ref_t(buf_ref_t)
  ) u_prp_dma (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .ns_cfg(ns_cfg),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cmd_ns_ready(cmd_ns_ready),
      .cmd_split_valid(cmd_split_valid),
      .cmd_split_ready(cmd_split_ready),
      .cmd_split(cmd_split),
      .tag_ns_ok(tag_ns_ok),
      .tag_alloc_valid(tag_alloc_valid),
      .tag_alloc_ns(tag_alloc_ns),
      .tag_alloc_ready(tag_alloc_ready),
      .tag_alloc_tag(tag_alloc_tag),
      .buf_ns_ok(buf_ns_ok),
      .buf_alloc_valid(buf_alloc_valid),
      .buf_alloc_ns(buf_alloc_ns),
      .buf_alloc_ready(buf_alloc_ready),
      .buf_alloc_id(buf_alloc_id),
      .task_new_valid(task_new_valid),
      .task_new_ready(task_new_ready),
      .task_new(task_new),
      .dma_req_valid(dma_req_valid),
      .dma_req_ready(dma_req_ready),
      .dma_req(dma_req),
      .dma_rsp_valid(dma_rsp_valid),
      .dma_rsp_ready(dma_rsp_ready),
      .dma_rsp(dma_rsp),
      .host_ar_valid(dma_ar_valid),
      .host_ar_ready(dma_ar_ready),
      .host_ar(dma_ar),
      .host_ar_room(dma_ar_room),
      .host_r_valid(dma_r_valid),
      .host_r_ready(dma_r_ready),
      .host_r(dma_r),
      .host_aw_valid(dma_aw_valid),
      .host_aw_ready(dma_aw_ready),
      .host_aw(dma_aw),
      .host_w_valid(dma_w_valid),
      .host_w_ready(dma_w_ready),
      .host_w(dma_w),
      .host_b_valid(dma_b_valid),
      .host_b_ready(dma_b_ready),
      .host_b(dma_b),
      .cb_wr_valid(cb_wr_valid[CbWrHost]),
      .cb_wr_ready(cb_wr_ready[CbWrHost]),
      .cb_wr(cb_wr[CbWrHost]),
      .cb_rd_valid(cb_rd_valid[CbRdHost]),
      .cb_rd_ready(cb_rd_ready[CbRdHost]),
      .cb_rd(cb_rd[CbRdHost]),
      .cb_rd_rsp_valid(cb_rd_rsp_valid[CbRdHost]),
      .cb_rd_rsp(cb_rd_rsp[CbRdHost]),
      .admin_dma_valid(admin_dma_valid),
      .admin_dma_ready(admin_dma_ready),
      .admin_dma_req(admin_dma_req),
      .admin_dma_rsp_valid(admin_dma_rsp_valid),
      .admin_dma_rsp(admin_dma_rsp),
      .buf_ref_valid(dma_buf_ref_valid),
      .buf_ref_ready(dma_buf_ref_ready),
      .buf_ref(dma_buf_ref),
      .dma_idle(dma_idle)
  );

  // Buffer references: the sequencer's, and in a cycle without one the DMA
  // unit's return of a range-list buffer
  assign buf_ref_valid = seq_buf_ref_valid || dma_buf_ref_valid;
  assign buf_ref = seq_buf_ref_valid ? seq_buf_ref : dma_buf_ref;
  assign dma_buf_ref_ready = !seq_buf_ref_valid;

  cbg_chunk_buf #(
      .Cfg(Cfg),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .cb_wr_req_t(cb_wr_req_t),
      .buf_ref_t(buf_ref_t)
  ) u_chunk_buf (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .ns_cfg(ns_cfg),
      .buf_ns_ok(buf_ns_ok),
      .buf_alloc_valid(buf_alloc_valid),
      .buf_alloc_ns(buf_alloc_ns),
      .buf_alloc_ready(buf_alloc_ready),
      .buf_alloc_id(buf_alloc_id),
      .buf_ref_valid(buf_ref_valid),
      .buf_ref(buf_ref),
      .buf_nonzero(buf_nonzero),
      .wr_valid(cb_wr_valid),
      .wr_ready(cb_wr_ready),
      .wr(cb_wr),
      .rd_valid(cb_rd_valid),
      .rd_ready(cb_rd_ready),
      .rd(cb_rd),
      .rd_rsp_valid(cb_rd_rsp_valid),
      .rd_rsp(cb_rd_rsp)
  );

  cbg_sha_farm #(
      .Cfg(Cfg),
      .sha_req_t(sha_req_t),
      .sha_rsp_t(sha_rsp_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .tbl_wr_t(tbl_wr_t)
  ) u_sha_farm (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(sha_req_valid),
      .req_ready(sha_req_ready),
      .req(sha_req),
      .rsp_valid(sha_rsp_valid),
      .rsp_ready(sha_rsp_ready),
      .rsp(sha_rsp),
      .cb_rd_valid(cb_rd_valid[CbRdSha]),
      .cb_rd_ready(cb_rd_ready[CbRdSha]),
      .cb_rd(cb_rd[CbRdSha]),
      .cb_rd_rsp_valid(cb_rd_rsp_valid[CbRdSha]),
      .cb_rd_rsp(cb_rd_rsp[CbRdSha]),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .ns_cfg(ns_cfg),
      .dom_cfg(dom_cfg),
      .idle(sha_idle)
  );

  cbg_inflight #(
      .Cfg(Cfg),
      .task_new_t(task_new_t),
      .task_done_t(task_done_t),
      .dma_req_t(dma_req_t),
      .dma_rsp_t(dma_rsp_t),
      .sha_req_t(sha_req_t),
      .sha_rsp_t(sha_rsp_t),
      .idx_req_t(idx_req_t),
      .idx_rsp_t(idx_rsp_t),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t),
      .be_req_t(be_req_t),
      .be_rsp_t(be_rsp_t),
      .buf_ref_t(buf_ref_t)
  ) u_inflight (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .ns_cfg(ns_cfg),
      .tag_ns_ok(tag_ns_ok),
      .tag_alloc_valid(tag_alloc_valid),
      .tag_alloc_ns(tag_alloc_ns),
      .tag_alloc_ready(tag_alloc_ready),
      .tag_alloc_tag(tag_alloc_tag),
      .task_new_valid(task_new_valid),
      .task_new_ready(task_new_ready),
      .task_new(task_new),
      .dma_req_valid(dma_req_valid),
      .dma_req_ready(dma_req_ready),
      .dma_req(dma_req),
      .dma_rsp_valid(dma_rsp_valid),
      .dma_rsp_ready(dma_rsp_ready),
      .dma_rsp(dma_rsp),
      .sha_req_valid(sha_req_valid),
      .sha_req_ready(sha_req_ready),
      .sha_req(sha_req),
      .sha_rsp_valid(sha_rsp_valid),
      .sha_rsp_ready(sha_rsp_ready),
      .sha_rsp(sha_rsp),
      .idx_req_valid(idx_req_valid),
      .idx_req_ready(idx_req_ready),
      .idx_req(idx_req),
      .idx_rsp_valid(idx_rsp_valid),
      .idx_rsp_ready(idx_rsp_ready),
      .idx_rsp(idx_rsp),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp_ready(map_rsp_ready),
      .map_rsp(map_rsp),
      .be_req_valid(be_req_valid),
      .be_req_ready(be_req_ready),
      .be_req(be_req),
      .be_rsp_valid(be_rsp_valid),
      .be_rsp_ready(be_rsp_ready),
      .be_rsp(be_rsp),
      .buf_ref_valid(seq_buf_ref_valid),
      .buf_ref(seq_buf_ref),
      .buf_nonzero(buf_nonzero),
      .task_done_valid(task_done_valid),
      .task_done_ready(task_done_ready),
      .task_done(task_done),
      .tasks_idle(tasks_idle),
      .stats(inflight_stats)
  );

  cbg_index #(
      .Cfg(Cfg),
      .idx_req_t(idx_req_t),
      .idx_rsp_t(idx_rsp_t),
      .mc_req_t(mc_req_t),
      .mc_rsp_t(mc_rsp_t),
      .tbl_wr_t(tbl_wr_t)
  ) u_index (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .req_valid(idx_req_valid),
      .req_ready(idx_req_ready),
      .req(idx_req),
      .rsp_valid(idx_rsp_valid),
      .rsp_ready(idx_rsp_ready),
      .rsp(idx_rsp),
      .mc_req_valid(mc_req_valid[McIndex]),
      .mc_req_ready(mc_req_ready[McIndex]),
      .mc_req(mc_req[McIndex]),
      .mc_rsp_valid(mc_rsp_valid[McIndex]),
      .mc_rsp_ready(mc_rsp_ready[McIndex]),
      .mc_rsp(mc_rsp[McIndex]),
      .events(index_events)
  );

  cbg_map_ref #(
      .Cfg(Cfg),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t),
      .mc_req_t(mc_req_t),
      .mc_rsp_t(mc_rsp_t)
  ) u_map_ref (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .ns_cfg(ns_cfg),
      .ring_load_valid(ring_load_valid),
      .ring_load_head(ring_load_head),
      .ring_load_tail(ring_load_tail),
      .ring_head(ring_head),
      .ring_tail(ring_tail),
      .req_valid(map_req_valid),
      .req_ready(map_req_ready),
      .req(map_req),
      .rsp_valid(map_rsp_valid),
      .rsp_ready(map_rsp_ready),
      .rsp(map_rsp),
      .mc_req_valid(mc_req_valid[McMapRef]),
      .mc_req_ready(mc_req_ready[McMapRef]),
      .mc_req(mc_req[McMapRef]),
      .mc_rsp_valid(mc_rsp_valid[McMapRef]),
      .mc_rsp_ready(mc_rsp_ready[McMapRef]),
      .mc_rsp(mc_rsp[McMapRef])
  );

  cbg_meta_cache #(
      .Cfg(Cfg),
      .mc_req_t(mc_req_t),
      .mc_rsp_t(mc_rsp_t),
      .daxi_ar_t(daxi_ar_t),
      .daxi_r_t(daxi_r_t),
      .daxi_aw_t(daxi_aw_t),
      .daxi_w_t(daxi_w_t),
      .daxi_b_t(daxi_b_t)
  ) u_meta_cache (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .dom_cfg(dom_cfg),
      .req_valid(mc_req_valid),
      .req_ready(mc_req_ready),
      .req(mc_req),
      .rsp_valid(mc_rsp_valid),
      .rsp_ready(mc_rsp_ready),
      .rsp(mc_rsp),
      .clean_req(clean_req),
      .clean_busy(clean_busy),
      .dram_ar_valid(m_dram_arvalid),
      .dram_ar_ready(m_dram_arready),
      .dram_ar(dram_ar),
      .dram_r_valid(m_dram_rvalid),
      .dram_r_ready(m_dram_rready),
      .dram_r(dram_r),
      .dram_aw_valid(m_dram_awvalid),
      .dram_aw_ready(m_dram_awready),
      .dram_aw(dram_aw),
      .dram_w_valid(m_dram_wvalid),
      .dram_w_ready(m_dram_wready),
      .dram_w(dram_w),
      .dram_b_valid(m_dram_bvalid),
      .dram_b_ready(m_dram_bready),
      .dram_b(dram_b),
      .idle(cache_idle),
      .events(cache_events)
  );

  cbg_backend #(
      .Cfg(Cfg),
      .be_req_t(be_req_t),
      .be_rsp_t(be_rsp_t),
      .flash_cmd_t(flash_cmd_t),
      .flash_cpl_t(flash_cpl_t),
      .fdata_t(fdata_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .cb_wr_req_t(cb_wr_req_t)
  ) u_backend (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .dom_cfg(dom_cfg),
      .req_valid(be_req_valid),
      .req_ready(be_req_ready),
      .req(be_req),
      .rsp_valid(be_rsp_valid),
      .rsp_ready(be_rsp_ready),
      .rsp(be_rsp),
      .flash_cmd_valid(flash_cmd_valid),
      .flash_cmd_ready(flash_cmd_ready),
      .flash_cmd(flash_cmd),
      .flash_cpl_valid(flash_cpl_valid),
      .flash_cpl_ready(flash_cpl_ready),
      .flash_cpl(flash_cpl),
      .flash_wr_valid(flash_wr_tvalid),
      .flash_wr_ready(flash_wr_tready),
      .flash_wr(flash_wr),
      .flash_rd_valid(flash_rd_tvalid),
      .flash_rd_ready(flash_rd_tready),
      .flash_rd(flash_rd),
      .cb_out_valid(cb_rd_valid[CbRdFlash]),
      .cb_out_ready(cb_rd_ready[CbRdFlash]),
      .cb_out(cb_rd[CbRdFlash]),
      .cb_out_rsp_valid(cb_rd_rsp_valid[CbRdFlash]),
      .cb_out_rsp(cb_rd_rsp[CbRdFlash]),
      .cb_cmp_valid(cb_rd_valid[CbRdVerify]),
      .cb_cmp_ready(cb_rd_ready[CbRdVerify]),
      .cb_cmp(cb_rd[CbRdVerify]),
      .cb_cmp_rsp_valid(cb_rd_rsp_valid[CbRdVerify]),
      .cb_cmp_rsp(cb_rd_rsp[CbRdVerify]),
      .cb_in_valid(cb_wr_valid[CbWrFlash]),
      .cb_in_ready(cb_wr_ready[CbWrFlash]),
      .cb_in(cb_wr[CbWrFlash]),
      .idle(backend_idle),
      .stats(backend_stats)
  );

  cbg_cq_post #(
      .Cfg(Cfg),
      .doorbell_t(doorbell_t),
      .tbl_wr_t(tbl_wr_t),
      .cmd_open_t(cmd_open_t),
      .cmd_split_t(cmd_split_t),
      .task_done_t(task_done_t),
      .admin_cpl_t(admin_cpl_t),
      .slot_free_t(slot_free_t),
      .cq_consumed_t(cq_consumed_t),
      .haxi_aw_t(haxi_aw_t),
      .haxi_w_t(haxi_w_t),
      .haxi_b_t(haxi_b_t)
  ) u_cq_post (
      .clk(clk),
      .rst_n(rst_n),
      .dom_cfg(dom_cfg),
      .ct_seed_valid(ct_seed_valid),
      .ct_seed_domain(ct_seed_domain),
      .ct_seed_class(ct_seed_class),
      .cq_db_valid(cq_db_valid),
      .cq_db(cq_db),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .cmd_open_valid(cmd_open_valid),
      .cmd_open_ready(cmd_open_ready),
      .cmd_open(cmd_open),
      .cmd_split_valid(cmd_split_valid),
      .cmd_split_ready(cmd_split_ready),
      .cmd_split(cmd_split),
      .task_done_valid(task_done_valid),
      .task_done_ready(task_done_ready),
      .task_done(task_done),
      .admin_cpl_valid(admin_cpl_valid),
      .admin_cpl_ready(admin_cpl_ready),
      .admin_cpl(admin_cpl),
      .sq_head(sq_head),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .cq_consumed_valid(cq_consumed_valid),
      .cq_consumed(cq_consumed),
      .host_aw_valid(cqe_aw_valid),
      .host_aw_ready(cqe_aw_ready),
      .host_aw(cqe_aw),
      .host_w_valid(cqe_w_valid),
      .host_w_ready(cqe_w_ready),
      .host_w(cqe_w),
      .host_b_valid(cqe_b_valid),
      .host_b_ready(cqe_b_ready),
      .host_b(cqe_b),
      .msix_valid(msix_valid),
      .msix_ready(msix_ready),
      .msix_vector(msix_vector),
      .cq_idle(cq_idle),
      .events(cq_post_events),
      .stats(cq_post_stats),
      .held_cycles(held_cycles),
      .ct_early_valid(ct_early_valid),
      .ct_early_domain(ct_early_domain)
  );

  // ---------------------------------------------------------------------------
  // Host AXI mux: reads for prp_dma (0) and sq_fetch (1), writes for prp_dma (0)
  // and cq_post (1)
  // ---------------------------------------------------------------------------

  logic [1:0] mux_ar_valid;
  logic [1:0] mux_ar_ready;
  haxi_ar_t mux_ar[2];
  logic [1:0] mux_r_valid;
  logic [1:0] mux_r_ready;
  haxi_r_t mux_r;
  logic [1:0] mux_aw_valid;
  logic [1:0] mux_aw_ready;
  haxi_aw_t mux_aw[2];
  logic [1:0] mux_w_valid;
  logic [1:0] mux_w_ready;
  haxi_w_t mux_w[2];
  logic [1:0] mux_b_valid;
  logic [1:0] mux_b_ready;
  haxi_b_t mux_b;

  assign mux_ar_valid = {fetch_ar_valid, dma_ar_valid};
  assign mux_ar[0] = dma_ar;
  assign mux_ar[1] = fetch_ar;
  assign dma_ar_ready = mux_ar_ready[0];
  assign fetch_ar_ready = mux_ar_ready[1];
  assign dma_r_valid = mux_r_valid[0];
  assign fetch_r_valid = mux_r_valid[1];
  assign mux_r_ready = {fetch_r_ready, dma_r_ready};
  assign dma_r = mux_r;
  assign fetch_r = mux_r;

  assign mux_aw_valid = {cqe_aw_valid, dma_aw_valid};
  assign mux_aw[0] = dma_aw;
  assign mux_aw[1] = cqe_aw;
  assign dma_aw_ready = mux_aw_ready[0];
  assign cqe_aw_ready = mux_aw_ready[1];
  assign mux_w_valid = {cqe_w_valid, dma_w_valid};
  assign mux_w[0] = dma_w;
  assign mux_w[1] = cqe_w;
  assign dma_w_ready = mux_w_ready[0];
  assign cqe_w_ready = mux_w_ready[1];
  assign dma_b_valid = mux_b_valid[0];
  assign cqe_b_valid = mux_b_valid[1];
  assign mux_b_ready = {cqe_b_ready, dma_b_ready};
  assign dma_b = mux_b;
  assign cqe_b = mux_b;

  cbg_host_axi_mux #(
      .ar_t         (haxi_ar_t),
      .r_t          (haxi_r_t),
      .aw_t         (haxi_aw_t),
      .w_t          (haxi_w_t),
      .b_t          (haxi_b_t),
      .ReadBeatLimit(Cfg.HostReadBeats),
      .ReadBeatFloor(HostBurstBeats),
      .ReadBeatSlack(HostReadSlack)
  ) u_host_axi_mux (
      .clk(clk),
      .rst_n(rst_n),
      .client_ar_valid(mux_ar_valid),
      .client_ar_ready(mux_ar_ready),
      .client_ar(mux_ar),
      .client_r_valid(mux_r_valid),
      .client_r_ready(mux_r_ready),
      .client_r(mux_r),
      .client_ar_room(dma_ar_room),
      .client_aw_valid(mux_aw_valid),
      .client_aw_ready(mux_aw_ready),
      .client_aw(mux_aw),
      .client_w_valid(mux_w_valid),
      .client_w_ready(mux_w_ready),
      .client_w(mux_w),
      .client_b_valid(mux_b_valid),
      .client_b_ready(mux_b_ready),
      .client_b(mux_b),
      .host_ar_valid(m_host_arvalid),
      .host_ar_ready(m_host_arready),
      .host_ar(host_ar),
      .host_r_valid(m_host_rvalid),
      .host_r_ready(m_host_rready),
      .host_r(host_r),
      .host_aw_valid(m_host_awvalid),
      .host_aw_ready(m_host_awready),
      .host_aw(host_aw),
      .host_w_valid(m_host_wvalid),
      .host_w_ready(m_host_wready),
      .host_w(host_w),
      .host_b_valid(m_host_bvalid),
      .host_b_ready(m_host_bready),
      .host_b(host_b)
  );

  // ---------------------------------------------------------------------------
  // Boundary bus flattening
  // ---------------------------------------------------------------------------

  assign m_host_arid = host_ar.id;
  assign m_host_araddr = host_ar.addr;
  assign m_host_arlen = host_ar.len;
  assign m_host_arsize = 3'd6;
  assign m_host_arburst = 2'b01;
  assign host_r = '{id: m_host_rid, data: m_host_rdata, resp: m_host_rresp, last: m_host_rlast};

  assign m_host_awid = host_aw.id;
  assign m_host_awaddr = host_aw.addr;
  assign m_host_awlen = host_aw.len;
  assign m_host_awsize = 3'd6;
  assign m_host_awburst = 2'b01;
  assign m_host_wdata = host_w.data;
  assign m_host_wstrb = host_w.strb;
  assign m_host_wlast = host_w.last;
  assign host_b = '{id: m_host_bid, resp: m_host_bresp};

  assign m_dram_arid = dram_ar.id[Cfg.DramIdW-1:0];
  assign m_dram_araddr = dram_ar.addr;
  assign m_dram_arlen = dram_ar.len;
  assign m_dram_arsize = 3'd5;
  assign m_dram_arburst = 2'b01;
  assign dram_r = '{
          id: daxi_id_t'(m_dram_rid),
          data: m_dram_rdata,
          resp: m_dram_rresp,
          last: m_dram_rlast
      };

  assign m_dram_awid = dram_aw.id[Cfg.DramIdW-1:0];
  assign m_dram_awaddr = dram_aw.addr;
  assign m_dram_awlen = dram_aw.len;
  assign m_dram_awsize = 3'd5;
  assign m_dram_awburst = 2'b01;
  assign m_dram_wdata = dram_w.data;
  assign m_dram_wstrb = dram_w.strb;
  assign m_dram_wlast = dram_w.last;
  assign dram_b = '{id: daxi_id_t'(m_dram_bid), resp: m_dram_bresp};

  assign flash_cmd_tag = flash_cmd.tag;
  assign flash_cmd_op = flash_cmd.op;
  assign flash_cmd_fua = flash_cmd.fua;
  assign flash_cmd_domain = flash_cmd.domain;
  assign flash_cmd_block = flash_cmd.block;
  assign flash_cpl = '{tag: flash_cpl_tag, status: flash_status_e'(flash_cpl_status)};

  assign flash_wr_tdata = flash_wr.data;
  assign flash_wr_tlast = flash_wr.last;
  assign flash_wr_tid = flash_wr.id;
  assign flash_rd = '{data: flash_rd_tdata, last: flash_rd_tlast, id: flash_rd_tid};

`ifndef SYNTHESIS
  // Every VALID the block drives holds, with its payload, until READY
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_awvalid && !m_host_awready |=> m_host_awvalid && $stable(
      {m_host_awid, m_host_awaddr, m_host_awlen}
  ))
  else $error("host AW withdrawn or changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_wvalid && !m_host_wready |=> m_host_wvalid && $stable(
      {m_host_wdata, m_host_wstrb, m_host_wlast}
  ))
  else $error("host W withdrawn or changed before WREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_arvalid && !m_host_arready |=> m_host_arvalid && $stable(
      {m_host_arid, m_host_araddr, m_host_arlen}
  ))
  else $error("host AR withdrawn or changed before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dram_awvalid && !m_dram_awready |=> m_dram_awvalid && $stable(
      {m_dram_awid, m_dram_awaddr, m_dram_awlen}
  ))
  else $error("DRAM AW withdrawn or changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dram_wvalid && !m_dram_wready |=> m_dram_wvalid && $stable(
      {m_dram_wdata, m_dram_wstrb, m_dram_wlast}
  ))
  else $error("DRAM W withdrawn or changed before WREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dram_arvalid && !m_dram_arready |=> m_dram_arvalid && $stable(
      {m_dram_arid, m_dram_araddr, m_dram_arlen}
  ))
  else $error("DRAM AR withdrawn or changed before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_valid && !msix_ready |=> msix_valid && $stable(
      msix_vector
  ))
  else $error("MSI-X request withdrawn or changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      flash_cmd_valid && !flash_cmd_ready |=> flash_cmd_valid && $stable(
      {flash_cmd_tag, flash_cmd_op, flash_cmd_fua, flash_cmd_domain, flash_cmd_block}
  ))
  else $error("flash command withdrawn or changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      flash_wr_tvalid && !flash_wr_tready |=> flash_wr_tvalid && $stable(
      {flash_wr_tdata, flash_wr_tlast, flash_wr_tid}
  ))
  else $error("flash write beat withdrawn or changed before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bar_bvalid && !s_bar_bready |=> s_bar_bvalid && $stable(
      s_bar_bresp
  ))
  else $error("BAR write response withdrawn before BREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bar_rvalid && !s_bar_rready |=> s_bar_rvalid && $stable(
      {s_bar_rdata, s_bar_rresp}
  ))
  else $error("BAR read data withdrawn or changed before RREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mgmt_bvalid && !s_mgmt_bready |=> s_mgmt_bvalid && $stable(
      s_mgmt_bresp
  ))
  else $error("management write response withdrawn before BREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mgmt_rvalid && !s_mgmt_rready |=> s_mgmt_rvalid && $stable(
      {s_mgmt_rdata, s_mgmt_rresp}
  ))
  else $error("management read data withdrawn or changed before RREADY");

  // W never waits for AWREADY. While an AW waits at a master port and no beat
  // of its own burst has been offered, write data must appear within
  // AwStallLimit cycles. The limit is loose because a data write first reads
  // its lines from the chunk buffer.
  localparam int unsigned AwStallLimit = 256;

  // W bursts follow AW order, so the waiting AW's burst has begun once more
  // bursts have had their first beat taken than AWs have been taken. A slave
  // may take every beat and still hold AWREADY, and the check then rests.
  int                                host_w_lead;
  int                                dram_w_lead;
  logic                              host_w_inside;
  logic                              dram_w_inside;
  logic                              host_w_first;
  logic                              dram_w_first;
  logic [$clog2(AwStallLimit+1)-1:0] host_aw_stall;
  logic [$clog2(AwStallLimit+1)-1:0] dram_aw_stall;

  assign host_w_first = m_host_wvalid && m_host_wready && !host_w_inside;
  assign dram_w_first = m_dram_wvalid && m_dram_wready && !dram_w_inside;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_w_lead   <= 0;
      dram_w_lead   <= 0;
      host_w_inside <= 1'b0;
      dram_w_inside <= 1'b0;
    end else begin
      host_w_lead <= host_w_lead + int'(host_w_first) - int'(m_host_awvalid && m_host_awready);
      dram_w_lead <= dram_w_lead + int'(dram_w_first) - int'(m_dram_awvalid && m_dram_awready);
      if (m_host_wvalid && m_host_wready) host_w_inside <= !m_host_wlast;
      if (m_dram_wvalid && m_dram_wready) dram_w_inside <= !m_dram_wlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_aw_stall <= '0;
      dram_aw_stall <= '0;
    end else begin
      if (!m_host_awvalid || m_host_awready || m_host_wvalid || host_w_lead > 0)
        host_aw_stall <= '0;
      else if (32'(host_aw_stall) < AwStallLimit) host_aw_stall <= host_aw_stall + 1'b1;
      if (!m_dram_awvalid || m_dram_awready || m_dram_wvalid || dram_w_lead > 0)
        dram_aw_stall <= '0;
      else if (32'(dram_aw_stall) < AwStallLimit) dram_aw_stall <= dram_aw_stall + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(host_aw_stall) < AwStallLimit)
  else $error("host AW waited %0d cycles without write data", AwStallLimit);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dram_aw_stall) < AwStallLimit)
  else $error("DRAM AW waited %0d cycles without write data", AwStallLimit);
`endif

endmodule
