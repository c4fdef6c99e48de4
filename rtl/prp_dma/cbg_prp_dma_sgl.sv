// SGL side of the DMA unit: the walk at task creation, the resolver that
// walks a task's list at DMA time, and the SGL read and write engines that
// move its pieces. The chunk buffer ports and the host write port are shared
// with the PRP engines here, and the three host read sources of the SGL blocks
// go out to the unit's read address arbiter. Range-list moves of Dataset
// Management commands join the task requests here, and their answers and
// buffer reads are steered back to the splitter.
module cbg_prp_dma_sgl
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type sgl_walk_start_t = cbg_sgl_pkg::sgl_walk_start_t,
    parameter type sgl_walk_entry_t = cbg_sgl_pkg::sgl_walk_entry_t,
    parameter type sgl_prefetch_t = cbg_sgl_pkg::sgl_prefetch_t,
    parameter type sgl_req_t = cbg_sgl_pkg::sgl_req_t,
    parameter type sgl_piece_t = cbg_sgl_pkg::sgl_piece_t,
    parameter type sgl_done_t = cbg_sgl_pkg::sgl_done_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type haxi_aw_t = cbg_pkg::haxi_aw_t,
    parameter type haxi_w_t = cbg_pkg::haxi_w_t,
    parameter type haxi_b_t = cbg_pkg::haxi_b_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t
) (
    input logic clk,
    input logic rst_n,

    // Walk at task creation
    input  logic                            walk_start_valid,
    output logic                            walk_start_ready,
    input  sgl_walk_start_t                 walk_start,
    output logic            [Cfg.NumNs-1:0] walk_entry_avail,
    input  logic                            walk_entry_rd_en,
    input  ns_t                             walk_entry_rd_ns,
    output sgl_walk_entry_t                 walk_entry_rd_data,
    input  logic                            walk_entry_pop,
    input  ns_t                             walk_entry_pop_ns,
    input  logic                            walk_prefetch_valid,
    output logic                            walk_prefetch_ready,
    input  sgl_prefetch_t                   walk_prefetch,
    output logic            [Cfg.NumNs-1:0] walk_prefetch_ok,

    // SGL task requests
    input  logic     sgl_req_valid,
    output logic     sgl_req_ready,
    input  sgl_req_t sgl_req,

    // Range-list moves
    input  logic       list_req_valid,
    output logic       list_req_ready,
    input  sgl_req_t   list_req,
    output logic       list_done_valid,
    input  logic       list_done_ready,
    output sgl_done_t  list_done,
    input  logic       list_cb_rd_valid,
    output logic       list_cb_rd_ready,
    input  cb_rd_req_t list_cb_rd,
    output logic       list_cb_rsp_valid,

    // Host read addresses
    output logic     walk_ar_valid,
    input  logic     walk_ar_ready,
    output haxi_ar_t walk_ar,
    output logic     list_ar_valid,
    input  logic     list_ar_ready,
    output haxi_ar_t list_ar,
    output logic     data_ar_valid,
    input  logic     data_ar_ready,
    output haxi_ar_t data_ar,

    // Host read data
    input  logic    r_valid,
    input  haxi_r_t r,
    output logic    r_sgl,
    output logic    r_sgl_data,
    output logic    data_r_ready,

    // Host writes of the PRP engine
    input  logic     prp_aw_valid,
    output logic     prp_aw_ready,
    input  haxi_aw_t prp_aw,
    input  logic     prp_w_valid,
    output logic     prp_w_ready,
    input  haxi_w_t  prp_w,
    output logic     prp_b_valid,
    input  logic     prp_b_ready,
    output haxi_b_t  prp_b,

    // Host write port
    output logic     host_aw_valid,
    input  logic     host_aw_ready,
    output haxi_aw_t host_aw,
    output logic     host_w_valid,
    input  logic     host_w_ready,
    output haxi_w_t  host_w,
    input  logic     host_b_valid,
    output logic     host_b_ready,
    input  haxi_b_t  host_b,

    // Chunk buffer writes
    input  logic       prp_cb_wr_valid,
    output logic       prp_cb_wr_ready,
    input  cb_wr_req_t prp_cb_wr,
    output logic       cb_wr_valid,
    input  logic       cb_wr_ready,
    output cb_wr_req_t cb_wr,

    // Chunk buffer reads
    input  logic       prp_cb_rd_valid,
    output logic       prp_cb_rd_ready,
    input  cb_rd_req_t prp_cb_rd,
    output logic       prp_cb_rd_rsp_valid,
    output logic       cb_rd_valid,
    input  logic       cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input  logic       cb_rd_rsp_valid,
    input  cb_rd_rsp_t cb_rd_rsp,

    // DMA responses, each also frees its resolver context
    output logic      read_done_valid,
    input  logic      read_done_ready,
    output sgl_done_t read_done,
    output logic      write_done_valid,
    input  logic      write_done_ready,
    output sgl_done_t write_done,

    output logic idle
);

  localparam int unsigned CbWriters = 2;
  localparam int unsigned CbReaders = 3;
  localparam int unsigned ReaderW = $clog2(CbReaders);

  logic                           walk_idle;
  logic                           to_walk;
  logic                           to_list;
  logic       [      SglCtxs-1:0] piece_valid;
  logic       [      SglCtxs-1:0] host_piece_valid;
  logic       [      SglCtxs-1:0] read_piece_ready;
  logic       [      SglCtxs-1:0] write_piece_ready;
  sgl_piece_t                     piece               [      SglCtxs];
  logic       [              1:0] release_valid;
  sgl_ctx_t                       release_ctx         [            2];
  logic                           resolve_idle;
  logic                           sgl_cb_wr_valid;
  logic                           sgl_cb_wr_ready;
  cb_wr_req_t                     sgl_cb_wr;
  logic                           read_idle;
  logic                           sgl_aw_valid;
  logic                           sgl_aw_ready;
  haxi_aw_t                       sgl_aw;
  logic                           sgl_w_valid;
  logic                           sgl_w_ready;
  haxi_w_t                        sgl_w;
  logic                           sgl_b_valid;
  logic                           sgl_b_ready;
  haxi_b_t                        sgl_b;
  logic                           sgl_cb_rd_valid;
  logic                           sgl_cb_rd_ready;
  cb_rd_req_t                     sgl_cb_rd;
  logic                           sgl_cb_rd_rsp_valid;
  logic                           write_idle;
  logic                           merge_idle;
  logic       [    CbWriters-1:0] cb_wr_gnt;
  logic                           cb_wr_gnt_valid;
  // Requesters are selected by the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           cb_wr_gnt_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      ReaderW-1:0] cb_rd_gnt_index;
  logic       [    CbReaders-1:0] cb_rd_gnt;
  logic                           cb_rd_gnt_valid;
  logic       [CbReadLatency-1:0] cb_rd_sent;
  logic       [      ReaderW-1:0] cb_rd_reader        [CbReadLatency];

  // Requests into the resolver
  logic       [              1:0] req_gnt;
  logic                           req_gnt_valid;
  // Requesters are selected by the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           req_gnt_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           resolve_req_valid;
  logic                           resolve_req_ready;
  sgl_req_t                       resolve_req;

  // Read engine answers, for a task or a range-list move
  logic                           engine_done_valid;
  logic                           engine_done_ready;
  sgl_done_t                      engine_done;
  logic       [      SglCtxs-1:0] ctx_list;
  logic                           done_list;

  // Read data steering by ID range
  assign to_walk = r.id[HostIdW-2:0] - SglWalkFirstId[HostIdW-2:0] < (HostIdW - 1)'(SglWalkIds);
  assign to_list = r.id[HostIdW-2:0] - SglListFirstId[HostIdW-2:0] < (HostIdW - 1)'(SglCtxs);
  assign r_sgl_data = r.id[HostIdW-2:0] - SglDataFirstId[HostIdW-2:0] < (HostIdW - 1)'(SglCtxs);
  assign r_sgl = to_walk || to_list || r_sgl_data;

  // Walk at task creation
  cbg_sgl_walk #(
      .Cfg             (Cfg),
      .sgl_walk_start_t(sgl_walk_start_t),
      .sgl_walk_entry_t(sgl_walk_entry_t),
      .sgl_prefetch_t  (sgl_prefetch_t),
      .haxi_ar_t       (haxi_ar_t),
      .haxi_r_t        (haxi_r_t)
  ) u_sgl_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (walk_start_valid),
      .start_ready   (walk_start_ready),
      .start         (walk_start),
      .entry_avail   (walk_entry_avail),
      .entry_rd_en   (walk_entry_rd_en),
      .entry_rd_ns   (walk_entry_rd_ns),
      .entry_rd_data (walk_entry_rd_data),
      .entry_pop     (walk_entry_pop),
      .entry_pop_ns  (walk_entry_pop_ns),
      .prefetch_valid(walk_prefetch_valid),
      .prefetch_ready(walk_prefetch_ready),
      .prefetch      (walk_prefetch),
      .prefetch_ok   (walk_prefetch_ok),
      .ar_valid      (walk_ar_valid),
      .ar_ready      (walk_ar_ready),
      .ar            (walk_ar),
      .r_valid       (r_valid && to_walk),
      .r             (r),
      .idle          (walk_idle)
  );

  // Task requests and range-list moves, registered into the resolver, which
  // is ready in every cycle after reset
  cbg_rr_arb #(
      .Requesters(2)
  ) u_req_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      ({list_req_valid, sgl_req_valid}),
      .hold     (1'b0),
      .accept   (resolve_req_ready),
      .gnt_valid(req_gnt_valid),
      .gnt      (req_gnt),
      .gnt_index(req_gnt_index)
  );

  assign sgl_req_ready  = req_gnt[0] && resolve_req_ready;
  assign list_req_ready = req_gnt[1] && resolve_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_req_valid <= 1'b0;
      resolve_req       <= '0;
    end else begin
      resolve_req_valid <= req_gnt_valid && resolve_req_ready;
      resolve_req       <= req_gnt[1] ? list_req : sgl_req;
    end
  end

  // Host pieces of SGL tasks
  cbg_sgl_resolve #(
      .Cfg        (Cfg),
      .sgl_req_t  (sgl_req_t),
      .sgl_piece_t(sgl_piece_t),
      .haxi_ar_t  (haxi_ar_t),
      .haxi_r_t   (haxi_r_t)
  ) u_sgl_resolve (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (resolve_req_valid),
      .req_ready    (resolve_req_ready),
      .req          (resolve_req),
      .piece_valid  (piece_valid),
      .piece_ready  (read_piece_ready | write_piece_ready),
      .piece        (piece),
      .release_valid(release_valid),
      .release_ctx  (release_ctx),
      .ar_valid     (list_ar_valid),
      .ar_ready     (list_ar_ready),
      .ar           (list_ar),
      .r_valid      (r_valid && to_list),
      .r            (r),
      .idle         (resolve_idle)
  );

  // Host to buffer
  cbg_sgl_host_read #(
      .sgl_piece_t(sgl_piece_t),
      .sgl_done_t (sgl_done_t),
      .haxi_ar_t  (haxi_ar_t),
      .haxi_r_t   (haxi_r_t),
      .cb_wr_req_t(cb_wr_req_t)
  ) u_sgl_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .piece_valid(piece_valid),
      .piece_ready(read_piece_ready),
      .piece      (piece),
      .ar_valid   (data_ar_valid),
      .ar_ready   (data_ar_ready),
      .ar         (data_ar),
      .r_valid    (r_valid && r_sgl_data),
      .r_ready    (data_r_ready),
      .r          (r),
      .cb_wr_valid(sgl_cb_wr_valid),
      .cb_wr_ready(sgl_cb_wr_ready),
      .cb_wr      (sgl_cb_wr),
      .done_valid (engine_done_valid),
      .done_ready (engine_done_ready),
      .done       (engine_done),
      .idle       (read_idle)
  );

  // A context's pieces all carry its request's op, so the op of the last
  // piece the read engine took tells a range-list move from a task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_list <= '0;
    end else begin
      for (int c = 0; c < int'(SglCtxs); c++) begin
        if (read_piece_ready[c]) ctx_list[c] <= piece[c].op == DmaListToBuffer;
      end
    end
  end

  assign done_list         = ctx_list[engine_done.ctx];
  assign read_done_valid   = engine_done_valid && !done_list;
  assign read_done         = engine_done;
  assign list_done_valid   = engine_done_valid && done_list;
  assign list_done         = engine_done;
  assign engine_done_ready = done_list ? list_done_ready : read_done_ready;

  // Buffer to host. Range-list pieces belong to the read engine alone, so
  // the write engine never sees them offered.
  for (genvar c = 0; c < int'(SglCtxs); c++) begin : g_host_pieces
    assign host_piece_valid[c] = piece_valid[c] && piece[c].op != DmaListToBuffer;
  end

  cbg_sgl_host_write #(
      .sgl_piece_t(sgl_piece_t),
      .sgl_done_t (sgl_done_t),
      .haxi_aw_t  (haxi_aw_t),
      .haxi_w_t   (haxi_w_t),
      .haxi_b_t   (haxi_b_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t)
  ) u_sgl_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .piece_valid    (host_piece_valid),
      .piece_ready    (write_piece_ready),
      .piece          (piece),
      .aw_valid       (sgl_aw_valid),
      .aw_ready       (sgl_aw_ready),
      .aw             (sgl_aw),
      .w_valid        (sgl_w_valid),
      .w_ready        (sgl_w_ready),
      .w              (sgl_w),
      .b_valid        (sgl_b_valid),
      .b_ready        (sgl_b_ready),
      .b              (sgl_b),
      .cb_rd_valid    (sgl_cb_rd_valid),
      .cb_rd_ready    (sgl_cb_rd_ready),
      .cb_rd          (sgl_cb_rd),
      .cb_rd_rsp_valid(sgl_cb_rd_rsp_valid),
      .cb_rd_rsp      (cb_rd_rsp),
      .done_valid     (write_done_valid),
      .done_ready     (write_done_ready),
      .done           (write_done),
      .idle           (write_idle)
  );

  // Context release
  assign release_valid  = {write_done_ready, engine_done_valid && engine_done_ready};
  assign release_ctx[0] = engine_done.ctx;
  assign release_ctx[1] = write_done.ctx;

  // Host writes of both engines
  cbg_prp_write_merge #(
      .haxi_aw_t(haxi_aw_t),
      .haxi_w_t (haxi_w_t),
      .haxi_b_t (haxi_b_t)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .prp_aw_valid (prp_aw_valid),
      .prp_aw_ready (prp_aw_ready),
      .prp_aw       (prp_aw),
      .prp_w_valid  (prp_w_valid),
      .prp_w_ready  (prp_w_ready),
      .prp_w        (prp_w),
      .prp_b_valid  (prp_b_valid),
      .prp_b_ready  (prp_b_ready),
      .prp_b        (prp_b),
      .sgl_aw_valid (sgl_aw_valid),
      .sgl_aw_ready (sgl_aw_ready),
      .sgl_aw       (sgl_aw),
      .sgl_w_valid  (sgl_w_valid),
      .sgl_w_ready  (sgl_w_ready),
      .sgl_w        (sgl_w),
      .sgl_b_valid  (sgl_b_valid),
      .sgl_b_ready  (sgl_b_ready),
      .sgl_b        (sgl_b),
      .host_aw_valid(host_aw_valid),
      .host_aw_ready(host_aw_ready),
      .host_aw      (host_aw),
      .host_w_valid (host_w_valid),
      .host_w_ready (host_w_ready),
      .host_w       (host_w),
      .host_b_valid (host_b_valid),
      .host_b_ready (host_b_ready),
      .host_b       (host_b),
      .idle         (merge_idle)
  );

  // Chunk buffer writes, one line per grant
  cbg_rr_arb #(
      .Requesters(CbWriters)
  ) u_cb_wr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      ({sgl_cb_wr_valid, prp_cb_wr_valid}),
      .hold     (1'b0),
      .accept   (cb_wr_ready),
      .gnt_valid(cb_wr_gnt_valid),
      .gnt      (cb_wr_gnt),
      .gnt_index(cb_wr_gnt_index)
  );

  assign cb_wr_valid = cb_wr_gnt_valid;
  assign cb_wr = cb_wr_gnt[1] ? sgl_cb_wr : prp_cb_wr;
  assign prp_cb_wr_ready = cb_wr_gnt[0] && cb_wr_ready;
  assign sgl_cb_wr_ready = cb_wr_gnt[1] && cb_wr_ready;

  // Chunk buffer reads. A response comes a fixed number of cycles after its
  // request, so a shift register of the readers steers it back.
  cbg_rr_arb #(
      .Requesters(CbReaders)
  ) u_cb_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      ({list_cb_rd_valid, sgl_cb_rd_valid, prp_cb_rd_valid}),
      .hold     (1'b0),
      .accept   (cb_rd_ready),
      .gnt_valid(cb_rd_gnt_valid),
      .gnt      (cb_rd_gnt),
      .gnt_index(cb_rd_gnt_index)
  );

  assign cb_rd_valid = cb_rd_gnt_valid;
  assign cb_rd = cb_rd_gnt[2] ? list_cb_rd : cb_rd_gnt[1] ? sgl_cb_rd : prp_cb_rd;
  assign prp_cb_rd_ready = cb_rd_gnt[0] && cb_rd_ready;
  assign sgl_cb_rd_ready = cb_rd_gnt[1] && cb_rd_ready;
  assign list_cb_rd_ready = cb_rd_gnt[2] && cb_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cb_rd_sent <= '0;
      for (int stage = 0; stage < int'(CbReadLatency); stage++) cb_rd_reader[stage] <= '0;
    end else begin
      cb_rd_sent <= {cb_rd_sent[CbReadLatency-2:0], cb_rd_valid && cb_rd_ready};
      cb_rd_reader[0] <= cb_rd_gnt_index;
      for (int stage = 1; stage < int'(CbReadLatency); stage++) begin
        cb_rd_reader[stage] <= cb_rd_reader[stage-1];
      end
    end
  end

  assign prp_cb_rd_rsp_valid = cb_rd_rsp_valid && cb_rd_reader[CbReadLatency-1] == ReaderW'(0);
  assign sgl_cb_rd_rsp_valid = cb_rd_rsp_valid && cb_rd_reader[CbReadLatency-1] == ReaderW'(1);
  assign list_cb_rsp_valid = cb_rd_rsp_valid && cb_rd_reader[CbReadLatency-1] == ReaderW'(2);

  assign idle = walk_idle && resolve_idle && read_idle && write_idle && merge_idle &&
      cb_rd_sent == '0;

`ifndef SYNTHESIS
  // Chunk buffer read responses
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_rsp_valid |-> cb_rd_sent[CbReadLatency-1])
  else $error("chunk buffer read response with no request");

  // Resolver requests and range-list answers
  assert property (@(posedge clk) disable iff (!rst_n) resolve_req_valid |-> resolve_req_ready)
  else $error("resolver request while the resolver is not ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      list_req_valid |-> list_req.op == DmaListToBuffer)
  else $error("range-list move with another op");
  assert property (@(posedge clk) disable iff (!rst_n)
      sgl_req_valid |-> sgl_req.op != DmaListToBuffer)
  else $error("task request with the range-list op");
  assert property (@(posedge clk) disable iff (!rst_n) list_done_valid |-> list_done_ready)
  else $error("range-list answer not taken at once");
`endif

endmodule
