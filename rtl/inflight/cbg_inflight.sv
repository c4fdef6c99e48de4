// Sequencer of every chunk task. Server responses and the grants of the
// digest and hazard tables enter one event pipeline, one per cycle, which
// reads the task's context, decides its next step and queues the request for
// that step's server. A task never has more than one thing outstanding, so
// each queue holds at most one entry per tag and the pipeline never stalls.
module cbg_inflight
  import cbg_pkg::*;
  import cbg_inflight_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type task_new_t = cbg_pkg::task_new_t,
    parameter type task_done_t = cbg_pkg::task_done_t,
    parameter type dma_req_t = cbg_pkg::dma_req_t,
    parameter type dma_rsp_t = cbg_pkg::dma_rsp_t,
    parameter type sha_req_t = cbg_pkg::sha_req_t,
    parameter type sha_rsp_t = cbg_pkg::sha_rsp_t,
    parameter type idx_req_t = cbg_pkg::idx_req_t,
    parameter type idx_rsp_t = cbg_pkg::idx_rsp_t,
    parameter type map_req_t = cbg_pkg::map_req_t,
    parameter type map_rsp_t = cbg_pkg::map_rsp_t,
    parameter type be_req_t = cbg_pkg::be_req_t,
    parameter type be_rsp_t = cbg_pkg::be_rsp_t,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t
) (
    input logic clk,
    input logic rst_n,
    input glb_cfg_t glb_cfg,
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    output logic [Cfg.NumNs-1:0] tag_ns_ok,
    input logic tag_alloc_valid,
    input ns_t tag_alloc_ns,
    output logic tag_alloc_ready,
    output tag_t tag_alloc_tag,
    input logic task_new_valid,
    output logic task_new_ready,
    input task_new_t task_new,
    output logic dma_req_valid,
    input logic dma_req_ready,
    output dma_req_t dma_req,
    input logic dma_rsp_valid,
    output logic dma_rsp_ready,
    input dma_rsp_t dma_rsp,
    output logic sha_req_valid,
    input logic sha_req_ready,
    output sha_req_t sha_req,
    input logic sha_rsp_valid,
    output logic sha_rsp_ready,
    input sha_rsp_t sha_rsp,
    output logic idx_req_valid,
    input logic idx_req_ready,
    output idx_req_t idx_req,
    input logic idx_rsp_valid,
    output logic idx_rsp_ready,
    // A freeing task keys the digest on its own domain
    /* verilator lint_off UNUSEDSIGNAL */
    input idx_rsp_t idx_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic map_req_valid,
    input logic map_req_ready,
    output map_req_t map_req,
    input logic map_rsp_valid,
    output logic map_rsp_ready,
    input map_rsp_t map_rsp,
    output logic be_req_valid,
    input logic be_req_ready,
    output be_req_t be_req,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input be_rsp_t be_rsp,
    output logic buf_ref_valid,
    output buf_ref_t buf_ref,
    input logic [Cfg.NumBufs-1:0] buf_nonzero,
    output logic task_done_valid,
    input logic task_done_ready,
    output task_done_t task_done,
    output logic tasks_idle,
    output stat_t stats
);

  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned IndexW = $clog2(NumTags);
  localparam int unsigned ContextW = $bits(context_t);

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  logic tag_alloc;
  logic tag_free;
  tag_t tag_free_tag;
  ns_t tag_free_ns;
  logic [NumTags-1:0] done_pending_next;

  assign tag_alloc_ready = tag_ns_ok[tag_alloc_ns];
  assign tag_alloc = tag_alloc_valid && tag_alloc_ready;

  cbg_inflight_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .glb_cfg     (glb_cfg),
      .ns_cfg      (ns_cfg),
      .alloc       (tag_alloc),
      .alloc_ns    (tag_alloc_ns),
      .free        (tag_free),
      .free_tag    (tag_free_tag),
      .free_ns     (tag_free_ns),
      .blocked_next(done_pending_next),
      .ns_ok       (tag_ns_ok),
      .next_tag    (tag_alloc_tag),
      .idle        (tasks_idle)
  );

  // ---------------------------------------------------------------------------
  // Event arbitration
  // ---------------------------------------------------------------------------

  logic digest_grant_valid;
  logic digest_grant_ready;
  tag_t digest_grant_tag;
  logic digest_grant_waited;
  logic hazard_grant_valid;
  logic hazard_grant_ready;
  tag_t hazard_grant_tag;

  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_gnt;
  logic [2:0] source_index;
  logic event_valid;
  seq_event_t event_in;

  assign source_valid = {
    hazard_grant_valid,
    digest_grant_valid,
    be_rsp_valid,
    map_rsp_valid,
    idx_rsp_valid,
    sha_rsp_valid,
    dma_rsp_valid,
    task_new_valid
  };

  cbg_rr_arb #(
      .Requesters(NumSources)
  ) u_event_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (source_valid),
      .hold     (1'b0),
      .accept   (1'b1),
      .gnt_valid(event_valid),
      .gnt      (source_gnt),
      .gnt_index(source_index)
  );

  assign task_new_ready = source_gnt[SrcNew];
  assign dma_rsp_ready = source_gnt[SrcDma];
  assign sha_rsp_ready = source_gnt[SrcSha];
  assign idx_rsp_ready = source_gnt[SrcIdx];
  assign map_rsp_ready = source_gnt[SrcMap];
  assign be_rsp_ready = source_gnt[SrcBe];
  assign digest_grant_ready = source_gnt[SrcDigest];
  assign hazard_grant_ready = source_gnt[SrcHazard];

  always_comb begin
    event_in = '0;
    event_in.source = source_e'(source_index);
    case (source_e'(source_index))
      SrcNew: begin
        event_in.tag  = task_new.tag;
        event_in.info = task_new;
      end
      SrcDma: begin
        event_in.tag    = dma_rsp.tag;
        event_in.status = dma_rsp.status;
      end
      SrcSha: begin
        event_in.tag    = sha_rsp.tag;
        event_in.digest = sha_rsp.digest;
      end
      SrcIdx: begin
        event_in.tag    = idx_rsp.tag;
        event_in.result = 3'(idx_rsp.result);
        event_in.digest = idx_rsp.digest;
        event_in.block  = idx_rsp.block;
        event_in.loc    = idx_rsp.loc;
      end
      SrcMap: begin
        event_in.tag    = map_rsp.tag;
        event_in.result = 3'(map_rsp.result);
        event_in.entry  = map_rsp.entry;
        event_in.block  = map_rsp.block;
        event_in.loc    = map_rsp.loc;
      end
      SrcBe: begin
        event_in.tag    = be_rsp.tag;
        event_in.result = 3'(be_rsp.result);
      end
      SrcDigest: begin
        event_in.tag    = digest_grant_tag;
        event_in.waited = digest_grant_waited;
      end
      default: begin
        event_in.tag = hazard_grant_tag;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Context and digest RAMs, read two cycles ahead of the step
  // ---------------------------------------------------------------------------

  logic stage1_valid;
  logic stage2_valid;
  seq_event_t stage1_event;
  seq_event_t stage2_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= event_valid;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_event <= event_in;
    stage2_event <= stage1_event;
  end

  logic context_we;
  tag_t context_tag;
  context_t context_wdata;
  logic [ContextW-1:0] context_rdata;
  logic digest_we;
  digest_t digest_wdata;
  digest_t digest_rdata;

  cbg_ram_1r1w #(
      .Depth    (NumTags),
      .Width    (ContextW),
      .OutputReg(1'b1)
  ) u_context (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (context_we),
      .wr_addr(context_tag[IndexW-1:0]),
      .wr_data(context_wdata),
      .rd_en  (event_valid),
      .rd_addr(event_in.tag[IndexW-1:0]),
      .rd_data(context_rdata)
  );

  cbg_ram_1r1w #(
      .Depth    (NumTags),
      .Width    (DigestW),
      .OutputReg(1'b1)
  ) u_digest (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (digest_we),
      .wr_addr(context_tag[IndexW-1:0]),
      .wr_data(digest_wdata),
      .rd_en  (event_valid),
      .rd_addr(event_in.tag[IndexW-1:0]),
      .rd_data(digest_rdata)
  );

  // Cycle count for the digest-to-commit span
  logic [SpanW-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------

  seq_event_t event_step;
  phase_e current_phase;
  context_t updated;
  step_t step_d;

  assign event_step = stage2_event;

  cbg_inflight_step #(
      .Cfg(Cfg)
  ) u_step (
      .event_step    (event_step),
      .stored_context(context_t'(context_rdata)),
      .digest_rdata  (digest_rdata),
      .now           (now),
      .buf_nonzero   (buf_nonzero),
      .current_phase (current_phase),
      .updated       (updated),
      .step          (step_d)
  );

  // ---------------------------------------------------------------------------
  // Step results, one cycle later
  // ---------------------------------------------------------------------------

  logic stage3_valid;
  step_t step;
  context_t stage3_context;
  phase_e stage3_phase;
  tag_t stage3_event_tag;
  logic stage3_new;
  digest_t stage3_digest;
  digest_t event_digest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
      step         <= '0;
    end else begin
      stage3_valid <= stage2_valid;
      step         <= stage2_valid ? step_d : '0;
    end
  end

  always_ff @(posedge clk) begin
    stage3_context   <= updated;
    stage3_phase     <= current_phase;
    stage3_event_tag <= event_step.tag;
    stage3_new       <= event_step.source == SrcNew;
    stage3_digest    <= digest_rdata;
    event_digest     <= stage2_event.digest;
  end

  assign context_we = stage3_valid;
  assign context_tag = stage3_context.info.tag;
  assign context_wdata = stage3_context;
  assign digest_we = step.digest_we;
  assign digest_wdata = event_digest;
  assign stats = step.stats;

  // ---------------------------------------------------------------------------
  // Requests and results
  // ---------------------------------------------------------------------------

  cbg_inflight_issue #(
      .Cfg        (Cfg),
      .task_done_t(task_done_t),
      .dma_req_t  (dma_req_t),
      .sha_req_t  (sha_req_t),
      .idx_req_t  (idx_req_t),
      .map_req_t  (map_req_t),
      .be_req_t   (be_req_t)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .step             (step),
      .stage3_context   (stage3_context),
      .step_digest      (stage3_digest),
      .dma_req_valid    (dma_req_valid),
      .dma_req_ready    (dma_req_ready),
      .dma_req          (dma_req),
      .sha_req_valid    (sha_req_valid),
      .sha_req_ready    (sha_req_ready),
      .sha_req          (sha_req),
      .idx_req_valid    (idx_req_valid),
      .idx_req_ready    (idx_req_ready),
      .idx_req          (idx_req),
      .map_req_valid    (map_req_valid),
      .map_req_ready    (map_req_ready),
      .map_req          (map_req),
      .be_req_valid     (be_req_valid),
      .be_req_ready     (be_req_ready),
      .be_req           (be_req),
      .task_done_valid  (task_done_valid),
      .task_done_ready  (task_done_ready),
      .task_done        (task_done),
      .done_pending_next(done_pending_next)
  );

  // ---------------------------------------------------------------------------
  // Key tables
  // ---------------------------------------------------------------------------

  cbg_inflight_digest #(
      .NumTags(NumTags),
      .KeyW   (DigestKeyW)
  ) u_digest_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (step.digest_op),
      .op_release  (step.digest_release),
      .op_tag      (context_tag),
      .op_key      (step.digest_key),
      .grant_valid (digest_grant_valid),
      .grant_ready (digest_grant_ready),
      .grant_tag   (digest_grant_tag),
      .grant_waited(digest_grant_waited)
  );

  cbg_inflight_hazard #(
      .NumTags(NumTags),
      .KeyW   (ChunkKeyW)
  ) u_hazard_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (step.hazard_op),
      .op_kind    (step.hazard_kind),
      .op_tag     (context_tag),
      .op_key     ({stage3_context.info.ns, stage3_context.info.chunk}),
      .op_write   (step.hazard_write),
      .op_wait    (step.hazard_wait),
      .grant_valid(hazard_grant_valid),
      .grant_ready(hazard_grant_ready),
      .grant_tag  (hazard_grant_tag)
  );

  // ---------------------------------------------------------------------------
  // Buffer release and tag free
  // ---------------------------------------------------------------------------

  assign buf_ref_valid = step.buf_release;

  always_comb begin
    buf_ref = '0;
    buf_ref.buf_id = stage3_context.info.buf_id;
    buf_ref.op = BufRelease;
  end

  assign tag_free = step.free;
  assign tag_free_tag = context_tag;
  assign tag_free_ns = stage3_context.info.ns;

`ifndef SYNTHESIS
  // Every response matches the step its task waits for
  assert property (@(posedge clk) disable iff (!rst_n) !step.unexpected)
  else $error("tag %0d got an event it did not wait for in phase %0d", context_tag, stage3_phase);

  // The context read belongs to the event's task
  assert property (@(posedge clk) disable iff (!rst_n) stage3_valid && !stage3_new |->
                   stage3_event_tag == context_tag)
  else $error("context of tag %0d read for an event of tag %0d", context_tag, stage3_event_tag);

  // Nothing is held when a tag is freed
  assert property (@(posedge clk) disable iff (!rst_n) step.free |->
                   !stage3_context.buf_held && !stage3_context.owner)
  else $error("tag %0d freed while holding a buffer or a digest", context_tag);

  // Task creation
  assert property (@(posedge clk) disable iff (!rst_n) tag_alloc_valid && !tag_alloc_ready |=>
                   tag_alloc_valid)
  else $error("tag request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) task_new_valid && !task_new_ready |=>
                   task_new_valid && $stable(
      task_new
  ))
  else $error("task_new changed while stalled");
`endif

endmodule
