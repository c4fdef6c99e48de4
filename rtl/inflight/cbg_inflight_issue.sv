// Request queues of the sequencer. Each step's request is rebuilt from the
// task's context as it stands after the step and pushed into its server's
// queue, and the task's result into the result queue. A task has at most one
// request or result queued, so a queue as deep as the tag count never fills.
module cbg_inflight_issue
  import cbg_pkg::*;
  import cbg_inflight_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type task_done_t = cbg_pkg::task_done_t,
    parameter type dma_req_t = cbg_pkg::dma_req_t,
    parameter type sha_req_t = cbg_pkg::sha_req_t,
    parameter type idx_req_t = cbg_pkg::idx_req_t,
    parameter type map_req_t = cbg_pkg::map_req_t,
    parameter type be_req_t = cbg_pkg::be_req_t,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned IndexW = $clog2(NumTags)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Only the request fields of the step are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                    step,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the fields that requests and results carry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  context_t                 stage3_context,
    /* verilator lint_on UNUSEDSIGNAL */
    input  digest_t                  step_digest,
    output logic                     dma_req_valid,
    input  logic                     dma_req_ready,
    output dma_req_t                 dma_req,
    output logic                     sha_req_valid,
    input  logic                     sha_req_ready,
    output sha_req_t                 sha_req,
    output logic                     idx_req_valid,
    input  logic                     idx_req_ready,
    output idx_req_t                 idx_req,
    output logic                     map_req_valid,
    input  logic                     map_req_ready,
    output map_req_t                 map_req,
    output logic                     be_req_valid,
    input  logic                     be_req_ready,
    output be_req_t                  be_req,
    output logic                     task_done_valid,
    input  logic                     task_done_ready,
    output task_done_t               task_done,
    output logic       [NumTags-1:0] done_pending_next
);

  localparam int unsigned QueueCountW = $clog2(NumTags + 1);

  tag_t context_tag;
  idx_op_e idx_op;
  map_op_e map_op;

  assign context_tag = stage3_context.info.tag;
  assign idx_op = step.idx_op;
  assign map_op = step.map_op;

  // Requests
  dma_req_t dma_entry;
  sha_req_t sha_entry;
  idx_req_t idx_entry;
  map_req_t map_entry;
  be_req_t be_entry;
  task_done_t done_entry;

  always_comb begin
    dma_entry = '0;
    dma_entry.tag = context_tag;
    dma_entry.op = step.dma_op;
    dma_entry.buf_id = stage3_context.info.buf_id;

    sha_entry = '0;
    sha_entry.tag = context_tag;
    sha_entry.buf_id = stage3_context.info.buf_id;
    sha_entry.ns = stage3_context.info.ns;
    sha_entry.domain = stage3_context.info.domain;

    idx_entry = '0;
    idx_entry.tag = context_tag;
    idx_entry.op = idx_op;
    idx_entry.domain = stage3_context.info.domain;
    idx_entry.digest = step_digest;
    idx_entry.block = (idx_op == IdxDelete) ? stage3_context.free_block : stage3_context.block;
    idx_entry.loc = stage3_context.loc;

    map_entry = '0;
    map_entry.tag = context_tag;
    map_entry.op = map_op;
    map_entry.ns = stage3_context.info.ns;
    map_entry.domain = stage3_context.info.domain;
    map_entry.chunk = stage3_context.info.chunk;
    map_entry.entry.state = stage3_context.commit_state;
    map_entry.entry.block = (stage3_context.commit_state == MapBlock) ? stage3_context.block : '0;
    map_entry.block = ((map_op == MapDecrement) || (map_op == MapPush)) ?
        stage3_context.free_block : stage3_context.block;
    map_entry.loc = stage3_context.loc;

    be_entry = '0;
    be_entry.tag = context_tag;
    be_entry.op = step.be_op;
    be_entry.block = stage3_context.block;
    be_entry.buf_id = stage3_context.info.buf_id;
    be_entry.ns = stage3_context.info.ns;
    be_entry.domain = stage3_context.info.domain;
    be_entry.fua = stage3_context.info.fua;
    be_entry.sectors = step.be_sectors;

    // The span ends at the L2P update answer, never at a later sync
    done_entry = '0;
    done_entry.slot = stage3_context.info.slot;
    done_entry.tag = context_tag;
    done_entry.status = stage3_context.status;
    done_entry.const_time = stage3_context.info.const_time;
    done_entry.domain = stage3_context.info.domain;
    done_entry.ct_class = (stage3_context.status == StsSuccess) ? stage3_context.ct_class : CtNone;
    done_entry.span = (done_entry.ct_class == CtNone) ? '0 :
        stage3_context.commit_time - stage3_context.span_start;
  end

  // Server queues
  logic dma_queue_ready;
  logic sha_queue_ready;
  logic idx_queue_ready;
  logic map_queue_ready;
  logic be_queue_ready;
  logic done_queue_ready;
  logic [QueueCountW-1:0] dma_queue_count;
  logic [QueueCountW-1:0] sha_queue_count;
  logic [QueueCountW-1:0] idx_queue_count;
  logic [QueueCountW-1:0] map_queue_count;
  logic [QueueCountW-1:0] be_queue_count;
  logic [QueueCountW-1:0] done_queue_count;

  cbg_fifo #(
      .payload_t(dma_req_t),
      .Depth    (NumTags)
  ) u_dma_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step.dma_push),
      .in_ready (dma_queue_ready),
      .in_data  (dma_entry),
      .out_valid(dma_req_valid),
      .out_ready(dma_req_ready),
      .out_data (dma_req),
      .count    (dma_queue_count)
  );

  cbg_fifo #(
      .payload_t(sha_req_t),
      .Depth    (NumTags)
  ) u_sha_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step.sha_push),
      .in_ready (sha_queue_ready),
      .in_data  (sha_entry),
      .out_valid(sha_req_valid),
      .out_ready(sha_req_ready),
      .out_data (sha_req),
      .count    (sha_queue_count)
  );

  cbg_fifo #(
      .payload_t(idx_req_t),
      .Depth    (NumTags)
  ) u_idx_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step.idx_push),
      .in_ready (idx_queue_ready),
      .in_data  (idx_entry),
      .out_valid(idx_req_valid),
      .out_ready(idx_req_ready),
      .out_data (idx_req),
      .count    (idx_queue_count)
  );

  cbg_fifo #(
      .payload_t(map_req_t),
      .Depth    (NumTags)
  ) u_map_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step.map_push),
      .in_ready (map_queue_ready),
      .in_data  (map_entry),
      .out_valid(map_req_valid),
      .out_ready(map_req_ready),
      .out_data (map_req),
      .count    (map_queue_count)
  );

  cbg_fifo #(
      .payload_t(be_req_t),
      .Depth    (NumTags)
  ) u_be_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step.be_push),
      .in_ready (be_queue_ready),
      .in_data  (be_entry),
      .out_valid(be_req_valid),
      .out_ready(be_req_ready),
      .out_data (be_req),
      .count    (be_queue_count)
  );

  cbg_fifo #(
      .payload_t(task_done_t),
      .Depth    (NumTags)
  ) u_done_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step.done_push),
      .in_ready (done_queue_ready),
      .in_data  (done_entry),
      .out_valid(task_done_valid),
      .out_ready(task_done_ready),
      .out_data (task_done),
      .count    (done_queue_count)
  );

  // A tag whose result is still queued is not handed out again, so the result
  // queue never holds two entries of one tag.
  logic [NumTags-1:0] done_pending;

  always_comb begin
    done_pending_next = done_pending;
    if (task_done_valid && task_done_ready) done_pending_next[task_done.tag[IndexW-1:0]] = 1'b0;
    if (step.done_push) done_pending_next[context_tag[IndexW-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_pending <= '0;
    else done_pending <= done_pending_next;
  end

`ifndef SYNTHESIS
  // Queues never fill
  assert property (@(posedge clk) disable iff (!rst_n) step.dma_push |-> dma_queue_ready)
  else $error("DMA request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) step.sha_push |-> sha_queue_ready)
  else $error("SHA request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) step.idx_push |-> idx_queue_ready)
  else $error("index request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) step.map_push |-> map_queue_ready)
  else $error("map request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) step.be_push |-> be_queue_ready)
  else $error("back-end request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) step.done_push |-> done_queue_ready)
  else $error("result queue full");
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(dma_queue_count) + 32'(sha_queue_count) + 32'(idx_queue_count) +
                   32'(map_queue_count) + 32'(be_queue_count) <= NumTags)
  else $error("more requests queued than tags");

  // One request per step
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {step.dma_push, step.sha_push, step.idx_push, step.map_push, step.be_push}
  ))
  else $error("two server requests from one step");

  // Results
  assert property (@(posedge clk) disable iff (!rst_n) (done_queue_count != '0) |->
                   (done_pending != '0))
  else $error("queued result without a pending tag");
  assert property (@(posedge clk) disable iff (!rst_n) task_done_valid && !task_done_ready |=>
                   task_done_valid && $stable(
      task_done
  ))
  else $error("task_done changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) step.done_push |->
                   !done_pending[context_tag[IndexW-1:0]])
  else $error("second result of tag %0d", context_tag);

  // A task asks nothing more once its tag is freed
  assert property (@(posedge clk) disable iff (!rst_n) step.free |->
                   !(step.dma_push || step.sha_push || step.idx_push || step.map_push ||
                     step.be_push))
  else $error("request of tag %0d beside its tag free", context_tag);
`endif

endmodule
