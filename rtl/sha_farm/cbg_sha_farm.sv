// SHA-256 fingerprint farm. Requests wait in per-namespace queues in the
// dispatcher, which hands a job to an engine as it nears the end of its
// chunk, along with the midstate of the job's domain from the table here.
// All engines share one chunk-buffer read port, whose in-order responses are
// steered back by a FIFO of engine numbers, and digests leave through one
// response register.
module cbg_sha_farm
  import cbg_sha_pkg::*;
#(
    parameter cbg_pkg::cbg_cfg_t Cfg = cbg_pkg::CbgCfgFull,
    parameter type sha_req_t = cbg_pkg::sha_req_t,
    parameter type sha_rsp_t = cbg_pkg::sha_rsp_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     req_valid,
    output logic     req_ready,
    input  sha_req_t req,

    output logic     rsp_valid,
    input  logic     rsp_ready,
    output sha_rsp_t rsp,

    output logic       cb_rd_valid,
    input  logic       cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input  logic       cb_rd_rsp_valid,
    input  cb_rd_rsp_t cb_rd_rsp,

    input logic    tbl_wr_valid,
    input tbl_wr_t tbl_wr,

    input cbg_pkg::ns_cfg_t ns_cfg[Cfg.NumNs],
    input cbg_pkg::dom_cfg_t dom_cfg[Cfg.NumDomains],

    output logic idle
);

  localparam int unsigned NumEngines = Cfg.NumEngines;
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned EngineIndexW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned OrderDepth = 1 << EngineIndexW;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned TagWidth = $bits(req.tag);
  localparam int unsigned BufWidth = $bits(req.buf_id);

  typedef logic [EngineIndexW-1:0] engine_index_t;

  // Midstates per domain
  state_t                          midstate_q          [NumDomains];
  logic                            midstate_write;

  // Dispatch
  logic                            job_valid;
  logic                            job_ready;
  sha_req_t                        job;
  logic                            dispatch_pending;
  logic                            job_gnt_valid;
  logic          [ NumEngines-1:0] job_gnt;
  engine_index_t                   job_gnt_index;

  // Engines
  logic          [ NumEngines-1:0] engine_want;
  logic          [ NumEngines-1:0] engine_load;
  logic          [ NumEngines-1:0] engine_rd_req;
  logic          [ NumEngines-1:0] engine_rd_grant;
  logic          [ NumEngines-1:0] engine_fill;
  logic          [ NumEngines-1:0] engine_result_valid;
  logic          [ NumEngines-1:0] engine_result_take;
  logic          [   TagWidth-1:0] engine_result_tag   [NumEngines];
  state_t                          engine_result_digest[NumEngines];
  logic          [ NumEngines-1:0] engine_busy;

  // Chunk-buffer reads
  cb_rd_req_t                      engine_rd           [NumEngines];
  cb_rd_rsp_t                      fill_rsp;
  logic          [OrderCountW-1:0] order_count;

  // Digests
  logic                            result_gnt_valid;
  logic          [ NumEngines-1:0] result_gnt;
  engine_index_t                   result_gnt_index;
  logic          [   TagWidth-1:0] result_tag;
  state_t                          result_digest;
  logic                            rsp_free;
  logic                            rsp_valid_q;
  sha_rsp_t                        rsp_q;

  // Midstate table. It has no reset, so firmware writes a domain's words
  // before the domain's first request. An engine copies the midstate when it
  // takes a job, and a new salt must wait until none of the domain's chunks
  // are queued or hashing.
  assign midstate_write = tbl_wr_valid && (tbl_wr.table_id == cbg_pkg::TblMidstate);

  always_ff @(posedge clk) begin
    for (int d = 0; d < int'(NumDomains); d++) begin
      for (int w = 0; w < int'(StateWords); w++) begin
        if (midstate_write && (32'(tbl_wr.index) == d) && (32'(tbl_wr.word) == w)) begin
          midstate_q[d][WordW*(StateWords-1-w)+:WordW] <= tbl_wr.data;
        end
      end
    end
  end

  // Request queues and scheduler
  cbg_sha_dispatch #(
      .Cfg      (Cfg),
      .sha_req_t(sha_req_t)
  ) u_dispatch (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (req),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job      (job),
      .ns_cfg   (ns_cfg),
      .dom_cfg  (dom_cfg),
      .pending  (dispatch_pending)
  );

  // Job to an engine that wants one
  cbg_rr_arb #(
      .Requesters(NumEngines)
  ) u_job_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (engine_want),
      .hold     (1'b0),
      .accept   (job_valid),
      .gnt_valid(job_gnt_valid),
      .gnt      (job_gnt),
      .gnt_index(job_gnt_index)
  );

  assign job_ready   = job_gnt_valid;
  assign engine_load = job_valid ? job_gnt : '0;

  // Engines
  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_engine
    cbg_sha_engine #(
        .TagWidth(TagWidth),
        .BufWidth(BufWidth)
    ) u_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .job_want     (engine_want[i]),
        .job_load     (engine_load[i]),
        .job_tag      (job.tag),
        .job_buf      (job.buf_id),
        .job_midstate (midstate_q[job.domain]),
        .rd_req       (engine_rd_req[i]),
        .rd_grant     (engine_rd_grant[i]),
        .rd_buf       (engine_rd[i].buf_id),
        .rd_line      (engine_rd[i].line),
        .fill_valid   (engine_fill[i]),
        .fill_data    (fill_rsp.data),
        .result_valid (engine_result_valid[i]),
        .result_take  (engine_result_take[i]),
        .result_tag   (engine_result_tag[i]),
        .result_digest(engine_result_digest[i]),
        .busy         (engine_busy[i])
    );
  end

  // Line reads. Each engine has at most one read outstanding, so the order
  // FIFO never fills. Its depth is rounded up to a power of two to keep its
  // pointers in range.
  cbg_engine_line_read #(
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .NumEngines (NumEngines),
      .OrderDepth (OrderDepth)
  ) u_line_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .engine_rd_req  (engine_rd_req),
      .engine_rd_gate ('1),
      .engine_rd      (engine_rd),
      .engine_rd_grant(engine_rd_grant),
      .engine_fill    (engine_fill),
      .fill_rsp       (fill_rsp),
      .cb_rd_valid    (cb_rd_valid),
      .cb_rd_ready    (cb_rd_ready),
      .cb_rd          (cb_rd),
      .cb_rd_rsp_valid(cb_rd_rsp_valid),
      .cb_rd_rsp      (cb_rd_rsp),
      .order_count    (order_count)
  );

  // Digest collection
  assign rsp_free = !rsp_valid_q || rsp_ready;

  cbg_rr_arb #(
      .Requesters(NumEngines)
  ) u_result_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (engine_result_valid),
      .hold     (1'b0),
      .accept   (rsp_free),
      .gnt_valid(result_gnt_valid),
      .gnt      (result_gnt),
      .gnt_index(result_gnt_index)
  );

  assign engine_result_take = rsp_free ? result_gnt : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else if (rsp_free) rsp_valid_q <= result_gnt_valid;
  end

  always_comb begin
    result_tag    = '0;
    result_digest = '0;
    for (int i = 0; i < int'(NumEngines); i++) begin
      if (result_gnt[i]) begin
        result_tag    = result_tag | engine_result_tag[i];
        result_digest = result_digest | engine_result_digest[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_free && result_gnt_valid) begin
      rsp_q        <= '0;
      rsp_q.tag    <= result_tag;
      rsp_q.digest <= result_digest;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp = rsp_q;

  assign idle = !dispatch_pending && (engine_busy == '0) && !rsp_valid_q;

`ifndef SYNTHESIS
  // Output handshakes hold under back-pressure
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("response changed before it was taken");

  // No line read outstanding when idle
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> order_count == '0)
  else $error("idle with a line read outstanding");

  // Jobs
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_load))
  else $error("job loaded into two engines");
  assert property (@(posedge clk) disable iff (!rst_n) job_gnt_valid |-> engine_want[job_gnt_index])
  else $error("job granted to an engine that has one");
  assert property (@(posedge clk) disable iff (!rst_n)
      result_gnt_valid |-> engine_result_valid[result_gnt_index])
  else $error("digest taken from an empty engine");
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> 32'(job.ns) < Cfg.NumNs)
  else $error("job namespace out of range");

  // Midstate writes address a domain word
  assert property (@(posedge clk) disable iff (!rst_n)
      midstate_write |-> 32'(tbl_wr.index) < NumDomains && 32'(tbl_wr.word) < StateWords)
  else $error("midstate write out of range");
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> 32'(job.domain) < NumDomains)
  else $error("job domain out of range");

  // Every accepted tag comes back exactly once
  logic [(1 << TagWidth)-1:0] tag_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (req_valid && req_ready) tag_busy_q[req.tag] <= 1'b1;
      if (rsp_valid && rsp_ready) tag_busy_q[rsp.tag] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> !tag_busy_q[req.tag])
  else $error("tag accepted while still in the farm");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> tag_busy_q[rsp.tag])
  else $error("response for a tag not in the farm");
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> tag_busy_q == '0)
  else $error("idle with a tag in the farm");
`endif

endmodule
