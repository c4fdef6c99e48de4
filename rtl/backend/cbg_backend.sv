// Flash back end. Every request takes a context whose index is also its flash
// tag, and waits in its namespace's queue until the deficit round-robin picks
// it, domain first and then namespace, among domains that have credits left.
// Write data streams from the buffer in command order, read data goes back
// into the buffer or into the verify compare, and a media error sends the same
// command out again up to twice before the request fails.
module cbg_backend
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type be_req_t = cbg_pkg::be_req_t,
    parameter type be_rsp_t = cbg_pkg::be_rsp_t,
    parameter type flash_cmd_t = cbg_pkg::flash_cmd_t,
    parameter type flash_cpl_t = cbg_pkg::flash_cpl_t,
    parameter type fdata_t = cbg_pkg::fdata_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t
) (
    input logic clk,
    input logic rst_n,
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    input dom_cfg_t dom_cfg[Cfg.NumDomains],
    input logic req_valid,
    output logic req_ready,
    input be_req_t req,
    output logic rsp_valid,
    input logic rsp_ready,
    output be_rsp_t rsp,
    output logic flash_cmd_valid,
    input logic flash_cmd_ready,
    output flash_cmd_t flash_cmd,
    input logic flash_cpl_valid,
    output logic flash_cpl_ready,
    input flash_cpl_t flash_cpl,
    output logic flash_wr_valid,
    input logic flash_wr_ready,
    output fdata_t flash_wr,
    input logic flash_rd_valid,
    output logic flash_rd_ready,
    input fdata_t flash_rd,
    output logic cb_out_valid,
    input logic cb_out_ready,
    output cb_rd_req_t cb_out,
    input logic cb_out_rsp_valid,
    input cb_rd_rsp_t cb_out_rsp,
    output logic cb_cmp_valid,
    input logic cb_cmp_ready,
    output cb_rd_req_t cb_cmp,
    input logic cb_cmp_rsp_valid,
    input cb_rd_rsp_t cb_cmp_rsp,
    output logic cb_in_valid,
    input logic cb_in_ready,
    output cb_wr_req_t cb_in,
    output logic idle,
    output stat_t stats
);

  localparam int unsigned Contexts = Cfg.NumTags;
  localparam int unsigned ContextW = $clog2(Contexts);
  localparam int unsigned QueueCountW = $clog2(Contexts + 1);
  localparam int unsigned NumNs = Cfg.NumNs;
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned NsIndexW = $clog2(NumNs);
  localparam int unsigned MaxAttempts = 3;
  localparam int unsigned RspDepth = 4;
  localparam int unsigned CplDepth = 4;

  typedef logic [ContextW-1:0] context_t;

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------

  logic         [Contexts-1:0] context_valid;
  logic         [Contexts-1:0] context_issued;
  tag_t                        context_tag     [Contexts];
  be_op_e                      context_op      [Contexts];
  block_t                      context_block   [Contexts];
  buf_id_t                     context_buf     [Contexts];
  dom_t                        context_domain  [Contexts];
  logic         [Contexts-1:0] context_fua;
  sector_mask_t                context_sectors [Contexts];
  logic         [         1:0] context_attempts[Contexts];

  logic                        free_any;
  context_t                    free_index;
  logic                        accept;
  logic                        release_valid;
  context_t                    release_index;

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int index = Contexts - 1; index >= 0; index--) begin
      if (!context_valid[index]) begin
        free_any   = 1'b1;
        free_index = context_t'(index);
      end
    end
  end

  // Requests are never refused for their domain's sake, because every task
  // can have one request here and there is a context for each task.
  assign req_ready = free_any;
  assign accept = req_valid && req_ready;

  // ---------------------------------------------------------------------------
  // Namespace queues and the deficit round robin
  // ---------------------------------------------------------------------------

  logic                    push_queue;
  logic     [NsIndexW-1:0] push_ns;
  logic                    queue_valid;
  context_t                queue_context;
  logic                    queue_take;

  assign push_ns = req.ns;

  assign push_queue = accept && req.op != BeZeroFill;

  // ---------------------------------------------------------------------------
  // Command issue, retries first
  // ---------------------------------------------------------------------------

  context_t                     completion_context;
  logic                         retry_valid;
  logic                         retry_ready;
  context_t                     retry_context;
  logic                         retry_push;
  logic                         retry_take;
  logic       [QueueCountW-1:0] retry_count;
  logic                         issue_valid;
  logic                         issue_ready;
  context_t                     issue_context;
  flash_cmd_t                   issue_cmd;
  logic                         write_push;

  cbg_fifo #(
      .payload_t(context_t),
      .Depth(Contexts)
  ) u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retry_push),
      .in_ready(retry_ready),
      .in_data(completion_context),
      .out_valid(retry_valid),
      .out_ready(retry_take),
      .out_data(retry_context),
      .count(retry_count)
  );

  assign issue_valid = retry_valid || queue_valid;
  assign issue_context = retry_valid ? retry_context : queue_context;
  assign retry_take = retry_valid && issue_ready;
  assign queue_take = !retry_valid && queue_valid && issue_ready;

  always_comb begin
    issue_cmd                   = '0;
    issue_cmd.tag[ContextW-1:0] = issue_context;
    issue_cmd.fua               = context_fua[issue_context];
    issue_cmd.domain            = context_domain[issue_context];
    issue_cmd.block             = context_block[issue_context];
    case (context_op[issue_context])
      BeWrite: issue_cmd.op = FlashWrite;
      BeFlush: issue_cmd.op = FlashFlush;
      default: issue_cmd.op = FlashRead;
    endcase
  end

  cbg_skid #(
      .payload_t(flash_cmd_t)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid),
      .in_ready(issue_ready),
      .in_data(issue_cmd),
      .out_valid(flash_cmd_valid),
      .out_ready(flash_cmd_ready),
      .out_data(flash_cmd)
  );

  assign write_push = flash_cmd_valid && flash_cmd_ready && flash_cmd.op == FlashWrite;

  // ---------------------------------------------------------------------------
  // Data paths
  // ---------------------------------------------------------------------------

  logic                       write_busy;
  logic                       read_busy;
  context_t                   beat_context;
  logic                       query_busy;
  logic                       query_mismatch;
  logic                       zero_push;
  logic                       zero_ready;
  logic                       zero_valid;
  context_t                   zero_context;
  logic     [QueueCountW-1:0] zero_count;
  logic                       zero_fill_ready;
  logic                       zero_done_valid;
  logic                       zero_done_ready;
  context_t                   zero_done_context;

  cbg_backend_write #(
      .Contexts(Contexts),
      .fdata_t(fdata_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(write_push),
      .push_context(flash_cmd.tag[ContextW-1:0]),
      .push_buf(context_buf[flash_cmd.tag[ContextW-1:0]]),
      .cb_out_valid(cb_out_valid),
      .cb_out_ready(cb_out_ready),
      .cb_out(cb_out),
      .cb_out_rsp_valid(cb_out_rsp_valid),
      .cb_out_rsp(cb_out_rsp),
      .flash_wr_valid(flash_wr_valid),
      .flash_wr_ready(flash_wr_ready),
      .flash_wr(flash_wr),
      .busy(write_busy)
  );

  // Zero fills wait here for the read side
  assign zero_push = accept && req.op == BeZeroFill;

  cbg_fifo #(
      .payload_t(context_t),
      .Depth(Contexts)
  ) u_zero (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(zero_push),
      .in_ready(zero_ready),
      .in_data(free_index),
      .out_valid(zero_valid),
      .out_ready(zero_fill_ready),
      .out_data(zero_context),
      .count(zero_count)
  );

  cbg_backend_read #(
      .Contexts(Contexts),
      .fdata_t(fdata_t),
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .cb_wr_req_t(cb_wr_req_t)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .flash_rd_valid(flash_rd_valid),
      .flash_rd_ready(flash_rd_ready),
      .flash_rd(flash_rd),
      .beat_context(beat_context),
      .beat_known(context_valid[beat_context] && context_issued[beat_context] &&
                  context_op[beat_context] inside {BeRead, BeVerify}),
      .beat_verify(context_op[beat_context] == BeVerify),
      .beat_buf(context_buf[beat_context]),
      .beat_sectors(context_sectors[beat_context]),
      .query_context(completion_context),
      .query_busy(query_busy),
      .query_mismatch(query_mismatch),
      .clear_valid(retry_take || queue_take),
      .clear_context(issue_context),
      .zero_valid(zero_valid),
      .zero_ready(zero_fill_ready),
      .zero_context(zero_context),
      .zero_buf(context_buf[zero_context]),
      .zero_sectors(context_sectors[zero_context]),
      .zero_done_valid(zero_done_valid),
      .zero_done_ready(zero_done_ready),
      .zero_done_context(zero_done_context),
      .cb_cmp_valid(cb_cmp_valid),
      .cb_cmp_ready(cb_cmp_ready),
      .cb_cmp(cb_cmp),
      .cb_cmp_rsp_valid(cb_cmp_rsp_valid),
      .cb_cmp_rsp(cb_cmp_rsp),
      .cb_in_valid(cb_in_valid),
      .cb_in_ready(cb_in_ready),
      .cb_in(cb_in),
      .busy(read_busy)
  );

  // ---------------------------------------------------------------------------
  // Completions and responses
  // ---------------------------------------------------------------------------

  logic                                completion_valid;
  logic                                completion_pop;
  flash_cpl_t                          completion;
  logic       [$clog2(CplDepth+1)-1:0] completion_count;
  logic                                completion_ready;
  logic                                media_failed;
  logic                                completion_retry;
  logic                                completion_final;
  logic                                rsp_push;
  logic                                rsp_push_ready;
  be_rsp_t                             rsp_data;
  logic       [$clog2(RspDepth+1)-1:0] rsp_count;
  be_result_e                          final_result;

  // Completions are taken from the first clock edge after reset
  logic                                cpl_open;
  logic                                cpl_fifo_ready;

  cbg_port_open u_cpl_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (cpl_open)
  );

  assign flash_cpl_ready = cpl_open && cpl_fifo_ready;

  cbg_fifo #(
      .payload_t(flash_cpl_t),
      .Depth(CplDepth)
  ) u_completions (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(flash_cpl_valid && cpl_open),
      .in_ready(cpl_fifo_ready),
      .in_data(flash_cpl),
      .out_valid(completion_valid),
      .out_ready(completion_pop),
      .out_data(completion),
      .count(completion_count)
  );

  // A completion waits until the read beats of its command have all been
  // written or compared.
  assign completion_context = completion.tag[ContextW-1:0];
  assign completion_ready = completion_valid && !query_busy;
  assign media_failed = completion.status == FlashMediaError;
  assign completion_retry = completion_ready && media_failed &&
      32'(context_attempts[completion_context]) < MaxAttempts - 1;
  assign completion_final = completion_ready && !completion_retry && rsp_push_ready;
  assign completion_pop = completion_retry || completion_final;
  assign retry_push = completion_retry;

  always_comb begin
    final_result = BeOk;
    if (context_op[completion_context] == BeVerify) begin
      if (media_failed || query_mismatch) final_result = BeMismatch;
    end else if (media_failed) begin
      final_result = BeMediaErr;
    end
  end

  assign zero_done_ready = rsp_push_ready && !completion_final;
  assign rsp_push = completion_final || (zero_done_valid && zero_done_ready);

  always_comb begin
    rsp_data = '0;
    if (completion_final) begin
      rsp_data.tag    = context_tag[completion_context];
      rsp_data.result = final_result;
    end else begin
      rsp_data.tag    = context_tag[zero_done_context];
      rsp_data.result = BeOk;
    end
  end

  cbg_fifo #(
      .payload_t(be_rsp_t),
      .Depth(RspDepth)
  ) u_responses (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_push),
      .in_ready(rsp_push_ready),
      .in_data(rsp_data),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data(rsp),
      .count(rsp_count)
  );

  assign release_valid = rsp_push;
  assign release_index = completion_final ? completion_context : zero_done_context;

  // Queues and credits, which are released at the final completion
  cbg_backend_dispatch #(
      .NumNs     (NumNs),
      .NumDomains(NumDomains),
      .Contexts  (Contexts)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (ns_cfg),
      .dom_cfg       (dom_cfg),
      .push_valid    (push_queue),
      .push_ns       (push_ns),
      .push_domain   (req.domain),
      .push_context  (free_index),
      .queue_valid   (queue_valid),
      .queue_context (queue_context),
      .queue_take    (queue_take),
      .take_domain   (context_domain[queue_context]),
      .release_valid (completion_final && context_op[completion_context] != BeZeroFill),
      .release_domain(context_domain[completion_context])
  );

  // ---------------------------------------------------------------------------
  // State updates
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_valid  <= '0;
      context_issued <= '0;
      context_fua    <= '0;
      for (int index = 0; index < Contexts; index++) begin
        context_tag[index]      <= '0;
        context_op[index]       <= BeWrite;
        context_block[index]    <= '0;
        context_buf[index]      <= '0;
        context_domain[index]   <= '0;
        context_sectors[index]  <= '0;
        context_attempts[index] <= '0;
      end
    end else begin
      // New request
      if (accept) begin
        context_valid[free_index]    <= 1'b1;
        context_issued[free_index]   <= 1'b0;
        context_tag[free_index]      <= req.tag;
        context_op[free_index]       <= req.op;
        context_block[free_index]    <= req.block;
        context_buf[free_index]      <= req.buf_id;
        context_domain[free_index]   <= req.domain;
        context_fua[free_index]      <= req.fua;
        context_sectors[free_index]  <= req.sectors;
        context_attempts[free_index] <= '0;
      end

      if (retry_take || queue_take) context_issued[issue_context] <= 1'b1;

      if (completion_retry) begin
        context_attempts[completion_context] <= context_attempts[completion_context] + 1'b1;
      end
      if (release_valid) context_valid[release_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats <= '0;
      idle  <= 1'b0;
    end else begin
      stats <= '0;
      stats.media_retry <= completion_retry;
      // Verify mismatches are counted by the sequencer, once per chunk
      stats.media_error <= completion_final && media_failed;
      idle <= context_valid == '0 && !write_busy && !read_busy && !flash_cmd_valid &&
          rsp_count == '0;
    end
  end

  // Queue counts and readies not needed, since every queue has a slot per context
  logic unused_counts;
  assign unused_counts = ^{retry_count, zero_count, completion_count, retry_ready, zero_ready};

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) flash_cmd_valid && !flash_cmd_ready |=> flash_cmd_valid && $stable(
      flash_cmd
  ))
  else $error("flash command changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("response changed before it was accepted");

  // Queues never overflow, since there is a slot for every context
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_ready)
  else $error("retry queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) zero_push |-> zero_ready)
  else $error("zero fill queue overrun");

  // Completions name a command in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      completion_valid |-> context_valid[completion_context] && context_issued[completion_context])
  else $error("flash completion for a tag with no command");

`endif

endmodule
