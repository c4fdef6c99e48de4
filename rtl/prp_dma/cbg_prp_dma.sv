// Command and data path between NVMe commands and chunk buffers. Commands
// are split into chunk tasks per namespace, each task keeps a record of where
// its data sits in the command's transfer, and the DMA requests of the
// sequencer turn that record into host page pieces that the read and write
// engines move. Admin data moves share the same engines. With SGL built, an
// SGL task's record holds a cursor into its list instead, and the SGL blocks
// walk the list at task creation and at DMA time and move its pieces beside
// the PRP engines, and a deallocate's range list over SGL is moved into a
// chunk buffer of its namespace, which is returned on the unit's own port.
module cbg_prp_dma
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type cmd_split_t = cbg_pkg::cmd_split_t,
    parameter type task_new_t = cbg_pkg::task_new_t,
    parameter type dma_req_t = cbg_pkg::dma_req_t,
    parameter type dma_rsp_t = cbg_pkg::dma_rsp_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type haxi_aw_t = cbg_pkg::haxi_aw_t,
    parameter type haxi_w_t = cbg_pkg::haxi_w_t,
    parameter type haxi_b_t = cbg_pkg::haxi_b_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t,
    parameter type admin_dma_req_t = cbg_pkg::admin_dma_req_t,
    parameter type admin_dma_rsp_t = cbg_pkg::admin_dma_rsp_t,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t
) (
    input logic clk,
    input logic rst_n,
    // Kept for a uniform unit interface, nothing in it is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    input logic cmd_valid,
    output logic cmd_ready,
    input cmd_t cmd,
    output logic [Cfg.NumNs-1:0] cmd_ns_ready,
    output logic cmd_split_valid,
    input logic cmd_split_ready,
    output cmd_split_t cmd_split,
    input logic [Cfg.NumNs-1:0] tag_ns_ok,
    output logic tag_alloc_valid,
    output ns_t tag_alloc_ns,
    input logic tag_alloc_ready,
    input tag_t tag_alloc_tag,
    input logic [Cfg.NumNs-1:0] buf_ns_ok,
    output logic buf_alloc_valid,
    output ns_t buf_alloc_ns,
    input logic buf_alloc_ready,
    input buf_id_t buf_alloc_id,
    output logic task_new_valid,
    input logic task_new_ready,
    output task_new_t task_new,
    input logic dma_req_valid,
    output logic dma_req_ready,
    input dma_req_t dma_req,
    output logic dma_rsp_valid,
    input logic dma_rsp_ready,
    output dma_rsp_t dma_rsp,
    output logic host_ar_valid,
    input logic host_ar_ready,
    output haxi_ar_t host_ar,
    input logic [$clog2(Cfg.HostReadBeats+1)-1:0] host_ar_room,
    input logic host_r_valid,
    output logic host_r_ready,
    input haxi_r_t host_r,
    output logic host_aw_valid,
    input logic host_aw_ready,
    output haxi_aw_t host_aw,
    output logic host_w_valid,
    input logic host_w_ready,
    output haxi_w_t host_w,
    input logic host_b_valid,
    output logic host_b_ready,
    input haxi_b_t host_b,
    output logic cb_wr_valid,
    input logic cb_wr_ready,
    output cb_wr_req_t cb_wr,
    output logic cb_rd_valid,
    input logic cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input logic cb_rd_rsp_valid,
    input cb_rd_rsp_t cb_rd_rsp,
    input logic admin_dma_valid,
    output logic admin_dma_ready,
    input admin_dma_req_t admin_dma_req,
    output logic admin_dma_rsp_valid,
    output admin_dma_rsp_t admin_dma_rsp,
    output logic buf_ref_valid,
    input logic buf_ref_ready,
    output buf_ref_t buf_ref,
    output logic dma_idle
);

  localparam int unsigned PrpRecordWidth = 192;
  localparam int unsigned SglRecordWidth = $bits(sgl_record_t);
  // An SGL record is flagged in a bit above the larger of the two forms
  localparam int unsigned RecordWidth = (Cfg.Sgl == 0) ? PrpRecordWidth :
      1 + ((SglRecordWidth > PrpRecordWidth) ? SglRecordWidth : PrpRecordWidth);
  localparam int unsigned ListReads = 8;
  localparam logic [HostIdW-2:0] ListFirstId = 7'(Cfg.HostReads);
  localparam logic [HostIdW-2:0] RangeReadId = '1;
  localparam logic [HostIdW-2:0] RangeCheckId = RangeReadId - 1'b1;
  localparam int unsigned Sources = (Cfg.Sgl == 0) ? 3 : 6;
  localparam int unsigned DoneSources = (Cfg.Sgl == 0) ? 3 : 5;

  typedef struct packed {
    logic        admin;
    tag_t        tag;
    buf_id_t     buf_id;
    logic        zero;
    line_idx_t   first_line;
    host_addr_t  addr0;
    logic [12:0] len0;
    host_addr_t  addr1;
    logic [12:0] len1;
  } desc_t;

  typedef struct packed {
    logic    admin;
    tag_t    tag;
    status_t status;
  } done_t;

  logic                                      record_valid;
  tag_t                                      record_tag;
  logic            [        RecordWidth-1:0] record;
  logic                                      split_idle;
  logic                                      resolve_idle;
  logic                                      read_idle;
  logic                                      write_idle;
  logic                                      queue_idle;

  // Read address sources: task reads, list entries, range lists, and with
  // SGL the walker, the SGL resolver and SGL task reads
  logic            [            Sources-1:0] ar_req;
  logic            [            Sources-1:0] ar_fit;
  logic            [            Sources-1:0] ar_gnt;
  logic                                      ar_gnt_valid;
  // Sources are selected by the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    $clog2(Sources)-1:0] ar_gnt_index;
  /* verilator lint_on UNUSEDSIGNAL */
  haxi_ar_t                                  ar_source           [    Sources];
  logic                                      range_ar_valid;
  haxi_ar_t                                  range_ar;
  logic                                      list_ar_valid;
  haxi_ar_t                                  list_ar;
  logic                                      data_ar_valid;
  haxi_ar_t                                  data_ar;
  logic                                      data_r_ready;
  logic                                      to_data;
  logic                                      to_range;

  logic                                      resolved_valid;
  logic                                      resolved_ready;
  logic                                      resolved_write;
  ns_t                                       resolved_ns;
  desc_t                                     resolved_desc;
  logic                                      read_desc_valid;
  logic                                      read_desc_ready;
  desc_t                                     read_desc;
  logic                                      write_want;
  logic                                      write_desc_valid;
  logic                                      write_desc_ready;
  desc_t                                     write_desc;

  // Completions: resolver errors, reads, writes, and with SGL the SGL reads
  // and writes
  logic            [        DoneSources-1:0] done_req;
  logic            [        DoneSources-1:0] done_gnt;
  logic                                      done_gnt_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [$clog2(DoneSources)-1:0] done_gnt_index;
  /* verilator lint_on UNUSEDSIGNAL */
  done_t                                     done_source         [DoneSources];
  done_t                                     done_pick;
  logic                                      done_accept;
  logic                                      rsp_fifo_ready;
  dma_rsp_t                                  rsp_fifo_in;
  logic            [                    1:0] rsp_count;
  logic                                      admin_busy;
  logic                                      admin_take;
  logic                                      admin_ready_raw;
  logic                                      running;
  logic                                      r_valid;
  logic                                      resolve_req_ready;

  // PRP engines' chunk buffer and host write channels
  logic                                      prp_cb_wr_valid;
  logic                                      prp_cb_wr_ready;
  cb_wr_req_t                                prp_cb_wr;
  logic                                      prp_cb_rd_valid;
  logic                                      prp_cb_rd_ready;
  cb_rd_req_t                                prp_cb_rd;
  logic                                      prp_cb_rd_rsp_valid;
  logic                                      prp_aw_valid;
  logic                                      prp_aw_ready;
  haxi_aw_t                                  prp_aw;
  logic                                      prp_w_valid;
  logic                                      prp_w_ready;
  haxi_w_t                                   prp_w;
  logic                                      prp_b_valid;
  logic                                      prp_b_ready;
  haxi_b_t                                   prp_b;

  // SGL walk and requests, read only with Cfg.Sgl set
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      walk_start_valid;
  sgl_walk_start_t                           walk_start;
  logic                                      walk_entry_rd_en;
  ns_t                                       walk_entry_rd_ns;
  logic                                      walk_entry_pop;
  ns_t                                       walk_entry_pop_ns;
  logic                                      walk_prefetch_valid;
  sgl_prefetch_t                             walk_prefetch;
  logic                                      sgl_req_valid;
  sgl_req_t                                  sgl_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      walk_start_ready;
  logic            [          Cfg.NumNs-1:0] walk_entry_avail;
  sgl_walk_entry_t                           walk_entry_rd_data;
  logic                                      walk_prefetch_ready;
  logic            [          Cfg.NumNs-1:0] walk_prefetch_ok;
  logic                                      sgl_req_ready;

  // Range-list moves, between the splitter and the SGL blocks, read only
  // with Cfg.Sgl set
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      list_req_valid;
  sgl_req_t                                  list_req;
  logic                                      list_done_ready;
  logic                                      list_cb_rd_valid;
  cb_rd_req_t                                list_cb_rd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      list_req_ready;
  logic                                      list_done_valid;
  sgl_done_t                                 list_done;
  logic                                      list_cb_rd_ready;
  logic                                      list_cb_rsp_valid;
  logic                                      to_sgl;
  logic                                      to_sgl_data;
  logic                                      sgl_data_r_ready;
  logic                                      sgl_idle;

  // Inputs ignored until after reset
  cbg_port_open u_running (
      .clk  (clk),
      .rst_n(rst_n),
      .open (running)
  );

  assign r_valid = host_r_valid && running;

  // Task creation
  cbg_prp_split #(
      .Cfg         (Cfg),
      .cmd_t       (cmd_t),
      .cmd_split_t (cmd_split_t),
      .task_new_t  (task_new_t),
      .haxi_ar_t   (haxi_ar_t),
      .haxi_r_t    (haxi_r_t),
      .cb_rd_req_t (cb_rd_req_t),
      .cb_rd_rsp_t (cb_rd_rsp_t),
      .buf_ref_t   (buf_ref_t),
      .RecordWidth (RecordWidth),
      .RangeReadId (RangeReadId),
      .RangeCheckId(RangeCheckId)
  ) u_split (
      .clk               (clk),
      .rst_n             (rst_n),
      .ns_cfg            (ns_cfg),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd               (cmd),
      .cmd_ns_ready      (cmd_ns_ready),
      .cmd_split_valid   (cmd_split_valid),
      .cmd_split_ready   (cmd_split_ready),
      .cmd_split         (cmd_split),
      .tag_ns_ok         (tag_ns_ok),
      .tag_alloc_valid   (tag_alloc_valid),
      .tag_alloc_ns      (tag_alloc_ns),
      .tag_alloc_ready   (tag_alloc_ready),
      .tag_alloc_tag     (tag_alloc_tag),
      .buf_ns_ok         (buf_ns_ok),
      .buf_alloc_valid   (buf_alloc_valid),
      .buf_alloc_ns      (buf_alloc_ns),
      .buf_alloc_ready   (buf_alloc_ready),
      .buf_alloc_id      (buf_alloc_id),
      .task_new_valid    (task_new_valid),
      .task_new_ready    (task_new_ready),
      .task_new          (task_new),
      .record_valid      (record_valid),
      .record_tag        (record_tag),
      .record            (record),
      .range_ar_valid    (range_ar_valid),
      .range_ar_ready    (ar_gnt[2] && host_ar_ready),
      .range_ar          (range_ar),
      .range_r_valid     (r_valid && to_range),
      .range_r           (host_r),
      .walk_start_valid  (walk_start_valid),
      .walk_start        (walk_start),
      .walk_entry_rd_en  (walk_entry_rd_en),
      .walk_entry_rd_ns  (walk_entry_rd_ns),
      .walk_entry_pop    (walk_entry_pop),
      .walk_entry_pop_ns (walk_entry_pop_ns),
      .prefetch_valid    (walk_prefetch_valid),
      .prefetch          (walk_prefetch),
      .walk_start_ready  (walk_start_ready),
      .walk_entry_avail  (walk_entry_avail),
      .walk_entry_rd_data(walk_entry_rd_data),
      .prefetch_ready    (walk_prefetch_ready),
      .prefetch_ok       (walk_prefetch_ok),
      .list_req_valid    (list_req_valid),
      .list_req_ready    (list_req_ready),
      .list_req          (list_req),
      .list_done_valid   (list_done_valid),
      .list_done_ready   (list_done_ready),
      .list_done         (list_done),
      .list_cb_rd_valid  (list_cb_rd_valid),
      .list_cb_rd_ready  (list_cb_rd_ready),
      .list_cb_rd        (list_cb_rd),
      .list_cb_rsp_valid (list_cb_rsp_valid),
      .list_cb_rsp       (cb_rd_rsp),
      .buf_ref_valid     (buf_ref_valid),
      .buf_ref_ready     (buf_ref_ready),
      .buf_ref           (buf_ref),
      .idle              (split_idle)
  );

  // Host pieces of each DMA request
  assign admin_take = admin_dma_valid && admin_dma_ready;

  cbg_prp_resolve #(
      .Cfg            (Cfg),
      .dma_req_t      (dma_req_t),
      .haxi_ar_t      (haxi_ar_t),
      .haxi_r_t       (haxi_r_t),
      .admin_dma_req_t(admin_dma_req_t),
      .desc_t         (desc_t),
      .done_t         (done_t),
      .RecordWidth    (RecordWidth),
      .Pending        (ListReads),
      .FirstId        (ListFirstId)
  ) u_resolve (
      .clk          (clk),
      .rst_n        (rst_n),
      .record_valid (record_valid),
      .record_tag   (record_tag),
      .record       (record),
      .ns_note_valid(task_new_valid && task_new_ready),
      .ns_note_tag  (task_new.tag),
      .ns_note_ns   (task_new.ns),
      .dma_req_valid(dma_req_valid && running),
      .dma_req_ready(resolve_req_ready),
      .dma_req      (dma_req),
      .admin_valid  (admin_dma_valid && !admin_busy && running),
      .admin_ready  (admin_ready_raw),
      .admin_req    (admin_dma_req),
      .list_ar_valid(list_ar_valid),
      .list_ar_ready(ar_gnt[1] && host_ar_ready),
      .list_ar      (list_ar),
      .list_r_valid (r_valid && !to_data && !to_range && !to_sgl),
      .list_r       (host_r),
      .task_valid   (resolved_valid),
      .task_ready   (resolved_ready),
      .task_write   (resolved_write),
      .task_ns      (resolved_ns),
      .task_desc    (resolved_desc),
      .error_valid  (done_req[0]),
      .error_ready  (done_gnt[0] && done_accept),
      .error_done   (done_source[0]),
      .sgl_req_valid(sgl_req_valid),
      .sgl_req_ready(sgl_req_ready),
      .sgl_req      (sgl_req),
      .idle         (resolve_idle)
  );

  assign admin_dma_ready = admin_ready_raw && !admin_busy && running;
  assign dma_req_ready   = resolve_req_ready && running;

  // Namespace queues of the data engines
  cbg_prp_task_queue #(
      .Cfg   (Cfg),
      .desc_t(desc_t)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (resolved_valid),
      .push_ready (resolved_ready),
      .push_write (resolved_write),
      .push_ns    (resolved_ns),
      .push_desc  (resolved_desc),
      .read_valid (read_desc_valid),
      .read_ready (read_desc_ready),
      .read_desc  (read_desc),
      .write_want (write_want),
      .write_valid(write_desc_valid),
      .write_ready(write_desc_ready),
      .write_desc (write_desc),
      .idle       (queue_idle)
  );

  // Host to buffer
  cbg_prp_host_read #(
      .desc_t     (desc_t),
      .done_t     (done_t),
      .haxi_ar_t  (haxi_ar_t),
      .haxi_r_t   (haxi_r_t),
      .cb_wr_req_t(cb_wr_req_t),
      .Ids        (Cfg.HostReads)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc_valid (read_desc_valid),
      .desc_ready (read_desc_ready),
      .desc       (read_desc),
      .ar_valid   (data_ar_valid),
      .ar_ready   (ar_gnt[0] && host_ar_ready),
      .ar         (data_ar),
      .r_valid    (r_valid && to_data),
      .r_ready    (data_r_ready),
      .r          (host_r),
      .cb_wr_valid(prp_cb_wr_valid),
      .cb_wr_ready(prp_cb_wr_ready),
      .cb_wr      (prp_cb_wr),
      .done_valid (done_req[1]),
      .done_ready (done_gnt[1] && done_accept),
      .done       (done_source[1]),
      .idle       (read_idle)
  );

  // Buffer to host
  cbg_prp_host_write #(
      .desc_t     (desc_t),
      .done_t     (done_t),
      .haxi_aw_t  (haxi_aw_t),
      .haxi_w_t   (haxi_w_t),
      .haxi_b_t   (haxi_b_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .next_want      (write_want),
      .desc_valid     (write_desc_valid),
      .desc_ready     (write_desc_ready),
      .desc           (write_desc),
      .aw_valid       (prp_aw_valid),
      .aw_ready       (prp_aw_ready),
      .aw             (prp_aw),
      .w_valid        (prp_w_valid),
      .w_ready        (prp_w_ready),
      .w              (prp_w),
      .b_valid        (prp_b_valid),
      .b_ready        (prp_b_ready),
      .b              (prp_b),
      .cb_rd_valid    (prp_cb_rd_valid),
      .cb_rd_ready    (prp_cb_rd_ready),
      .cb_rd          (prp_cb_rd),
      .cb_rd_rsp_valid(prp_cb_rd_rsp_valid),
      .cb_rd_rsp      (cb_rd_rsp),
      .done_valid     (done_req[2]),
      .done_ready     (done_gnt[2] && done_accept),
      .done           (done_source[2]),
      .idle           (write_idle)
  );

  // SGL blocks
  if (Cfg.Sgl != 0) begin : g_sgl
    logic      walk_ar_valid;
    haxi_ar_t  walk_ar;
    logic      sgl_list_ar_valid;
    haxi_ar_t  sgl_list_ar;
    logic      sgl_data_ar_valid;
    haxi_ar_t  sgl_data_ar;
    // Only tag and status are read here, the context is freed inside
    /* verilator lint_off UNUSEDSIGNAL */
    sgl_done_t read_done;
    sgl_done_t write_done;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      merge_b_ready;

    cbg_prp_dma_sgl #(
        .Cfg        (Cfg),
        .haxi_ar_t  (haxi_ar_t),
        .haxi_r_t   (haxi_r_t),
        .haxi_aw_t  (haxi_aw_t),
        .haxi_w_t   (haxi_w_t),
        .haxi_b_t   (haxi_b_t),
        .cb_rd_req_t(cb_rd_req_t),
        .cb_rd_rsp_t(cb_rd_rsp_t),
        .cb_wr_req_t(cb_wr_req_t)
    ) u_sgl (
        .clk                (clk),
        .rst_n              (rst_n),
        .walk_start_valid   (walk_start_valid),
        .walk_start_ready   (walk_start_ready),
        .walk_start         (walk_start),
        .walk_entry_avail   (walk_entry_avail),
        .walk_entry_rd_en   (walk_entry_rd_en),
        .walk_entry_rd_ns   (walk_entry_rd_ns),
        .walk_entry_rd_data (walk_entry_rd_data),
        .walk_entry_pop     (walk_entry_pop),
        .walk_entry_pop_ns  (walk_entry_pop_ns),
        .walk_prefetch_valid(walk_prefetch_valid),
        .walk_prefetch_ready(walk_prefetch_ready),
        .walk_prefetch      (walk_prefetch),
        .walk_prefetch_ok   (walk_prefetch_ok),
        .sgl_req_valid      (sgl_req_valid),
        .sgl_req_ready      (sgl_req_ready),
        .sgl_req            (sgl_req),
        .list_req_valid     (list_req_valid),
        .list_req_ready     (list_req_ready),
        .list_req           (list_req),
        .list_done_valid    (list_done_valid),
        .list_done_ready    (list_done_ready),
        .list_done          (list_done),
        .list_cb_rd_valid   (list_cb_rd_valid),
        .list_cb_rd_ready   (list_cb_rd_ready),
        .list_cb_rd         (list_cb_rd),
        .list_cb_rsp_valid  (list_cb_rsp_valid),
        .walk_ar_valid      (walk_ar_valid),
        .walk_ar_ready      (ar_gnt[3] && host_ar_ready),
        .walk_ar            (walk_ar),
        .list_ar_valid      (sgl_list_ar_valid),
        .list_ar_ready      (ar_gnt[4] && host_ar_ready),
        .list_ar            (sgl_list_ar),
        .data_ar_valid      (sgl_data_ar_valid),
        .data_ar_ready      (ar_gnt[5] && host_ar_ready),
        .data_ar            (sgl_data_ar),
        .r_valid            (r_valid),
        .r                  (host_r),
        .r_sgl              (to_sgl),
        .r_sgl_data         (to_sgl_data),
        .data_r_ready       (sgl_data_r_ready),
        .prp_aw_valid       (prp_aw_valid),
        .prp_aw_ready       (prp_aw_ready),
        .prp_aw             (prp_aw),
        .prp_w_valid        (prp_w_valid),
        .prp_w_ready        (prp_w_ready),
        .prp_w              (prp_w),
        .prp_b_valid        (prp_b_valid),
        .prp_b_ready        (prp_b_ready),
        .prp_b              (prp_b),
        .host_aw_valid      (host_aw_valid),
        .host_aw_ready      (host_aw_ready),
        .host_aw            (host_aw),
        .host_w_valid       (host_w_valid),
        .host_w_ready       (host_w_ready),
        .host_w             (host_w),
        .host_b_valid       (host_b_valid && running),
        .host_b_ready       (merge_b_ready),
        .host_b             (host_b),
        .prp_cb_wr_valid    (prp_cb_wr_valid),
        .prp_cb_wr_ready    (prp_cb_wr_ready),
        .prp_cb_wr          (prp_cb_wr),
        .cb_wr_valid        (cb_wr_valid),
        .cb_wr_ready        (cb_wr_ready),
        .cb_wr              (cb_wr),
        .prp_cb_rd_valid    (prp_cb_rd_valid),
        .prp_cb_rd_ready    (prp_cb_rd_ready),
        .prp_cb_rd          (prp_cb_rd),
        .prp_cb_rd_rsp_valid(prp_cb_rd_rsp_valid),
        .cb_rd_valid        (cb_rd_valid),
        .cb_rd_ready        (cb_rd_ready),
        .cb_rd              (cb_rd),
        .cb_rd_rsp_valid    (cb_rd_rsp_valid),
        .cb_rd_rsp          (cb_rd_rsp),
        .read_done_valid    (done_req[3]),
        .read_done_ready    (done_gnt[3] && done_accept),
        .read_done          (read_done),
        .write_done_valid   (done_req[4]),
        .write_done_ready   (done_gnt[4] && done_accept),
        .write_done         (write_done),
        .idle               (sgl_idle)
    );

    assign host_b_ready = running && merge_b_ready;

    // Read address sources of the SGL blocks
    assign ar_req[5:3] = {sgl_data_ar_valid, sgl_list_ar_valid, walk_ar_valid};
    assign ar_source[3] = walk_ar;
    assign ar_source[4] = sgl_list_ar;
    assign ar_source[5] = sgl_data_ar;

    // DMA responses of the SGL engines
    assign done_source[3] = '{admin: 1'b0, tag: read_done.tag, status: read_done.status};
    assign done_source[4] = '{admin: 1'b0, tag: write_done.tag, status: write_done.status};
  end else begin : g_prp_only
    assign walk_start_ready    = 1'b0;
    assign walk_entry_avail    = '0;
    assign walk_entry_rd_data  = '0;
    assign walk_prefetch_ready = 1'b0;
    assign walk_prefetch_ok    = '0;
    assign sgl_req_ready       = 1'b0;
    assign list_req_ready      = 1'b0;
    assign list_done_valid     = 1'b0;
    assign list_done           = '0;
    assign list_cb_rd_ready    = 1'b0;
    assign list_cb_rsp_valid   = 1'b0;
    assign to_sgl              = 1'b0;
    assign to_sgl_data         = 1'b0;
    assign sgl_data_r_ready    = 1'b0;
    assign sgl_idle            = 1'b1;
    assign cb_wr_valid         = prp_cb_wr_valid;
    assign cb_wr               = prp_cb_wr;
    assign prp_cb_wr_ready     = cb_wr_ready;
    assign cb_rd_valid         = prp_cb_rd_valid;
    assign cb_rd               = prp_cb_rd;
    assign prp_cb_rd_ready     = cb_rd_ready;
    assign prp_cb_rd_rsp_valid = cb_rd_rsp_valid;
    assign host_aw_valid       = prp_aw_valid;
    assign prp_aw_ready        = host_aw_ready;
    assign host_aw             = prp_aw;
    assign host_w_valid        = prp_w_valid;
    assign prp_w_ready         = host_w_ready;
    assign host_w              = prp_w;
    assign prp_b_valid         = host_b_valid && running;
    assign host_b_ready        = running && prp_b_ready;
    assign prp_b               = host_b;
  end

  // Read address arbitration
  assign ar_req[2:0]  = {range_ar_valid, list_ar_valid, data_ar_valid};
  assign ar_source[0] = data_ar;
  assign ar_source[1] = list_ar;
  assign ar_source[2] = range_ar;

  // A read is offered only once its beats fit in the room that the host port
  // has left. A read held there would keep the port from every other source,
  // and list reads stall the resolver for all namespaces.
  always_comb begin
    for (int source = 0; source < int'(Sources); source++) begin
      ar_fit[source] = ar_req[source] && 32'(ar_source[source].len) < 32'(host_ar_room);
    end
  end

  cbg_rr_arb #(
      .Requesters(Sources)
  ) u_ar_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ar_fit),
      .hold     (1'b0),
      .accept   (host_ar_ready),
      .gnt_valid(ar_gnt_valid),
      .gnt      (ar_gnt),
      .gnt_index(ar_gnt_index)
  );

  assign host_ar_valid = ar_gnt_valid;
  always_comb begin
    host_ar = '0;
    for (int source = 0; source < int'(Sources); source++) begin
      if (ar_gnt[source]) host_ar = ar_source[source];
    end
  end

  // Read data steering by ID
  assign to_data = !host_r.id[HostIdW-2];
  assign to_range = host_r.id[HostIdW-2:0] == RangeReadId || host_r.id[HostIdW-2:0] == RangeCheckId;
  assign host_r_ready = running && (to_data ? data_r_ready : to_sgl_data ? sgl_data_r_ready : 1'b1);

  // Completions
  cbg_rr_arb #(
      .Requesters(DoneSources)
  ) u_done_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (done_req),
      .hold     (1'b0),
      .accept   (done_accept),
      .gnt_valid(done_gnt_valid),
      .gnt      (done_gnt),
      .gnt_index(done_gnt_index)
  );

  always_comb begin
    done_pick = '0;
    for (int source = 0; source < int'(DoneSources); source++) begin
      if (done_gnt[source]) done_pick = done_source[source];
    end
  end

  assign done_accept = done_gnt_valid && (done_pick.admin || rsp_fifo_ready);
  assign rsp_fifo_in.tag = done_pick.tag;
  assign rsp_fifo_in.status = done_pick.status;

  cbg_fifo #(
      .payload_t(dma_rsp_t),
      .Depth    (2)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_accept && !done_pick.admin),
      .in_ready (rsp_fifo_ready),
      .in_data  (rsp_fifo_in),
      .out_valid(dma_rsp_valid),
      .out_ready(dma_rsp_ready),
      .out_data (dma_rsp),
      .count    (rsp_count)
  );

  // Admin moves, one at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_busy          <= 1'b0;
      admin_dma_rsp_valid <= 1'b0;
      admin_dma_rsp       <= '0;
    end else begin
      admin_dma_rsp_valid <= done_accept && done_pick.admin;
      if (done_accept && done_pick.admin) begin
        admin_dma_rsp.status <= done_pick.status;
        admin_busy           <= 1'b0;
      end
      if (admin_take) admin_busy <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_idle <= 1'b0;
    else
      dma_idle <= split_idle && resolve_idle && queue_idle && read_idle && write_idle && sgl_idle &&
        rsp_count == '0 && !admin_busy && !cmd_valid;
  end

`ifndef SYNTHESIS
  // Host channels
  assert property (@(posedge clk) disable iff (!rst_n) host_ar_valid && !host_ar_ready |=> host_ar_valid && $stable(
      host_ar
  ))
  else $error("read address changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ar_valid |-> 32'(host_ar.len) < 32'(host_ar_room))
  else $error("read address offered past the host read room");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ar_valid |-> 32'(host_ar.len) < 4096 / LineBytes)
  else $error("read longer than one 4 KiB page");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_r_valid && !to_data && !to_sgl_data |-> host_r_ready)
  else $error("list read data stalled");
  assert property (@(posedge clk) disable iff (!rst_n) dma_req_valid && !dma_req_ready |=> dma_req_valid)
  else $error("DMA request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) admin_dma_valid |-> 32'(admin_dma_req.length) <= 4096)
  else $error("admin DMA longer than a page");
`endif

endmodule
