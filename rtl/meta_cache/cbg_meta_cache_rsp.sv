// Response path of the metadata cache: the client response queues with their
// credits, and the answers of write-back requests, which wait for DRAM write
// responses. A McWriteBack waits for the write-back slots of its line. Every
// McWriteBackAll and clean joins the next sweep over all sets, which writes
// back each dirty line and is done once every slot it waits for is answered.
module cbg_meta_cache_rsp
  import cbg_pkg::*;
  import cbg_meta_cache_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type mc_rsp_t = cbg_pkg::mc_rsp_t,
    localparam int unsigned Sets = Cfg.CacheBytes / LineBytes / Cfg.CacheWays,
    localparam int unsigned SetW = $clog2(Sets),
    localparam int unsigned SweepCountW = $clog2(SweepWaiters + 1)
) (
    input logic clk,
    input logic rst_n,

    // Answers from the pipeline and the ops that may still give one
    input  logic    [McNumClients-1:0] pipe_push,
    input  mc_rsp_t                    pipe_rsp,
    input  logic    [             2:0] pipe_answers[McNumClients],
    output logic    [McNumClients-1:0] rsp_credit,

    // Client response ports
    output logic    rsp_valid[McNumClients],
    input  logic    rsp_ready[McNumClients],
    output mc_rsp_t rsp      [McNumClients],

    // Write-back requests from the compare stage
    input  logic                       sync_alloc,
    input  logic                       sync_client,
    input  logic     [            7:0] sync_id,
    input  wb_mask_t                   sync_mask,
    output logic     [        SyncW:0] sync_used,
    input  logic                       sweep_push,
    input  logic                       sweep_client,
    input  logic     [            7:0] sweep_id,
    output logic     [SweepCountW-1:0] sweep_used,

    // Sweeps
    input  logic            clean_req,
    output logic            clean_busy,
    output logic            scan_request,
    output logic [SetW-1:0] scan_set,
    input  logic            scan_go,
    input  logic            s2_clean_done,
    input  logic            s2_clean_more,

    // Write-back slots
    input wb_mask_t           wb_busy,
    input logic               wb_alloc,
    input logic     [WbW-1:0] wb_alloc_slot,
    input logic               wb_done_valid,
    input logic     [WbW-1:0] wb_done_slot,
    input logic               wb_done_error,

    output logic quiet
);

  typedef logic [SetW-1:0] set_t;
  typedef logic [1:0] generation_t;

  typedef struct packed {
    logic        client;
    logic [7:0]  id;
    generation_t generation;
  } sweep_waiter_t;

  wb_mask_t done_slot;
  wb_mask_t alloc_slot;

  assign done_slot  = wb_done_valid ? wb_mask_t'(1) << wb_done_slot : '0;
  assign alloc_slot = wb_alloc ? wb_mask_t'(1) << wb_alloc_slot : '0;

  // ---------------------------------------------------------------------------
  // McWriteBack waiters
  // ---------------------------------------------------------------------------

  logic     [SyncWaiters-1:0] sync_valid;
  logic     [SyncWaiters-1:0] sync_owner;
  logic     [            7:0] sync_tag        [SyncWaiters];
  wb_mask_t                   sync_wait       [SyncWaiters];
  logic     [SyncWaiters-1:0] sync_error;
  logic     [SyncWaiters-1:0] sync_ready;
  logic     [      SyncW-1:0] sync_free;
  logic     [      SyncW-1:0] sync_pick;
  logic                       sync_pick_valid;

  always_comb begin
    sync_free = '0;
    sync_used = '0;
    for (int waiter = SyncWaiters - 1; waiter >= 0; waiter--) begin
      if (!sync_valid[waiter]) sync_free = SyncW'(waiter);
      sync_used = sync_used + (SyncW + 1)'(sync_valid[waiter]);
      sync_ready[waiter] = sync_valid[waiter] && sync_wait[waiter] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweeps
  // ---------------------------------------------------------------------------

  logic                            scan_running;
  logic                            scan_scanning;
  logic                            scan_in_flight;
  wb_mask_t                        scan_wait;
  logic                            scan_error;
  logic                            scan_clean;
  logic                            next_wanted;
  logic                            next_clean;
  generation_t                     started;
  generation_t                     finished;
  logic                            finished_error;
  logic                            scan_start;
  logic                            scan_finish;

  sweep_waiter_t                   sweep_in;
  sweep_waiter_t                   sweep_head;
  logic                            sweep_head_valid;
  logic                            sweep_head_ready;
  logic                            sweep_pop;
  logic                            sweep_in_ready;
  logic          [SweepCountW-1:0] sweep_per_client [McNumClients];

  // A waiter joins the sweep that starts next, which may be this cycle's
  assign sweep_in.client = sweep_client;
  assign sweep_in.id = sweep_id;
  assign sweep_in.generation = started + 1'b1;

  cbg_fifo #(
      .payload_t(sweep_waiter_t),
      .Depth(SweepWaiters)
  ) u_sweep_waiters (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sweep_push),
      .in_ready(sweep_in_ready),
      .in_data(sweep_in),
      .out_valid(sweep_head_valid),
      .out_ready(sweep_pop),
      .out_data(sweep_head),
      .count(sweep_used)
  );

  assign sweep_head_ready = sweep_head_valid && sweep_head.generation == finished;

  // A new sweep waits until the answers of the last one are out, so that one
  // finished generation and its error flag are enough.
  assign scan_start = !scan_running && (next_wanted || next_clean || clean_req || sweep_push) &&
      !sweep_head_ready;
  assign scan_finish = scan_running && !scan_scanning && !scan_in_flight && scan_wait == '0;
  assign scan_request = scan_scanning && !scan_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_running   <= 1'b0;
      scan_scanning  <= 1'b0;
      scan_in_flight <= 1'b0;
      scan_set       <= '0;
      scan_wait      <= '0;
      scan_error     <= 1'b0;
      scan_clean     <= 1'b0;
      next_wanted    <= 1'b0;
      next_clean     <= 1'b0;
      started        <= '0;
      finished       <= '0;
      finished_error <= 1'b0;
      clean_busy     <= 1'b0;
    end else begin
      if (scan_start) begin
        scan_running  <= 1'b1;
        scan_scanning <= 1'b1;
        scan_set      <= '0;
        scan_wait     <= (wb_busy | alloc_slot) & ~done_slot;
        scan_error    <= 1'b0;
        scan_clean    <= next_clean || clean_req;
        next_wanted   <= 1'b0;
        next_clean    <= 1'b0;
        started       <= started + 1'b1;
      end else begin
        if (clean_req) next_clean <= 1'b1;
        if (sweep_push) next_wanted <= 1'b1;
      end

      // Every slot busy at the start or taken while scanning may hold a line
      // that was dirty when the sweep was asked for.
      if (scan_running) begin
        scan_wait <= (scan_wait | (scan_scanning ? alloc_slot : '0)) & ~done_slot;
        if (wb_done_error && scan_wait[wb_done_slot]) scan_error <= 1'b1;
      end

      // One clean step per set in flight
      if (scan_go) scan_in_flight <= 1'b1;
      if (s2_clean_done) begin
        scan_in_flight <= 1'b0;
        if (!s2_clean_more) begin
          scan_set <= scan_set + 1'b1;
          if (scan_set == set_t'(Sets - 1)) scan_scanning <= 1'b0;
        end
      end

      if (scan_finish) begin
        scan_running   <= 1'b0;
        scan_clean     <= 1'b0;
        finished       <= started;
        finished_error <= scan_error;
      end

      clean_busy <= clean_req || next_clean || (scan_running && scan_clean);
    end
  end

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------

  logic    [McNumClients-1:0] answer_push;
  logic    [McNumClients-1:0] answer_waiting;
  mc_rsp_t                    answer;
  logic    [McNumClients-1:0] fifo_push;
  logic    [McNumClients-1:0] fifo_push_ready;
  mc_rsp_t                    fifo_data       [McNumClients];
  logic    [   RspCountW-1:0] rsp_count       [McNumClients];

  // A waiter whose responses are all in is answered in a cycle in which the
  // pipeline does not answer its client. Its client takes no new request
  // meanwhile, so such a cycle comes within the pipeline depth.
  always_comb begin
    answer_push     = '0;
    answer_waiting  = '0;
    answer          = '0;
    sync_pick       = '0;
    sync_pick_valid = 1'b0;
    sweep_pop       = 1'b0;
    for (int waiter = 0; waiter < SyncWaiters; waiter++) begin
      if (sync_ready[waiter]) answer_waiting[sync_owner[waiter]] = 1'b1;
      if (sync_ready[waiter] && !sync_pick_valid && !pipe_push[sync_owner[waiter]]) begin
        sync_pick_valid = 1'b1;
        sync_pick = SyncW'(waiter);
      end
    end
    if (sweep_head_ready) answer_waiting[sweep_head.client] = 1'b1;
    if (sync_pick_valid) begin
      answer.id = sync_tag[sync_pick];
      answer.op = McWriteBack;
      answer.error = sync_error[sync_pick];
      answer_push[sync_owner[sync_pick]] = 1'b1;
    end else if (sweep_head_ready && !pipe_push[sweep_head.client]) begin
      answer.id = sweep_head.id;
      answer.op = McWriteBackAll;
      answer.error = finished_error;
      answer_push[sweep_head.client] = 1'b1;
      sweep_pop = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_valid <= '0;
      sync_owner <= '0;
      sync_error <= '0;
      for (int waiter = 0; waiter < SyncWaiters; waiter++) begin
        sync_tag[waiter]  <= '0;
        sync_wait[waiter] <= '0;
      end
      for (int client = 0; client < McNumClients; client++) sweep_per_client[client] <= '0;
    end else begin
      for (int waiter = 0; waiter < SyncWaiters; waiter++) begin
        sync_wait[waiter] <= sync_wait[waiter] & ~done_slot;
        if (wb_done_error && sync_wait[waiter][wb_done_slot]) sync_error[waiter] <= 1'b1;
      end
      if (sync_pick_valid) sync_valid[sync_pick] <= 1'b0;
      if (sync_alloc) begin
        sync_valid[sync_free] <= 1'b1;
        sync_owner[sync_free] <= sync_client;
        sync_tag[sync_free]   <= sync_id;
        sync_wait[sync_free]  <= sync_mask;
        sync_error[sync_free] <= 1'b0;
      end
      for (int client = 0; client < McNumClients; client++) begin
        sweep_per_client[client] <= sweep_per_client[client] +
            SweepCountW'(sweep_push && sweep_client == client[0]) -
            SweepCountW'(sweep_pop && sweep_head.client == client[0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response queues and credits
  // ---------------------------------------------------------------------------

  for (genvar client = 0; client < McNumClients; client++) begin : g_rsp
    logic [4:0] waiting;

    assign fifo_push[client] = pipe_push[client] || answer_push[client];
    assign fifo_data[client] = pipe_push[client] ? pipe_rsp : answer;

    cbg_fifo #(
        .payload_t(mc_rsp_t),
        .Depth(RspDepth)
    ) u_rsp_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(fifo_push[client]),
        .in_ready(fifo_push_ready[client]),
        .in_data(fifo_data[client]),
        .out_valid(rsp_valid[client]),
        .out_ready(rsp_ready[client]),
        .out_data(rsp[client]),
        .count(rsp_count[client])
    );

    // Every op in the pipeline and every waiter may still answer this client
    always_comb begin
      waiting = 5'(pipe_answers[client]) + 5'(sweep_per_client[client]);
      for (int waiter = 0; waiter < SyncWaiters; waiter++) begin
        waiting = waiting + 5'(sync_valid[waiter] && sync_owner[waiter] == client[0]);
      end
      rsp_credit[client] = (32'(rsp_count[client]) + 32'(waiting)) < RspDepth &&
          !answer_waiting[client];
    end
  end

  assign quiet = rsp_count[0] == '0 && rsp_count[1] == '0 && sync_valid == '0 &&
      !sweep_head_valid && !scan_running && !next_wanted && !next_clean;

`ifndef SYNTHESIS
  for (genvar client = 0; client < McNumClients; client++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push[client] |-> fifo_push_ready[client])
    else $error("response queue overrun");
    assert property (@(posedge clk) disable iff (!rst_n) !(pipe_push[client] && answer_push[client]))
    else $error("two answers for one client in a cycle");
  end

  assert property (@(posedge clk) disable iff (!rst_n) sync_alloc |-> !sync_valid[sync_free])
  else $error("write-back waiter taken while all are busy");
  assert property (@(posedge clk) disable iff (!rst_n) sweep_push |-> sweep_in_ready)
  else $error("sweep waiter queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) scan_go |-> scan_request)
  else $error("clean step issued with no sweep scanning");
  assert property (@(posedge clk) disable iff (!rst_n) s2_clean_done |-> scan_in_flight)
  else $error("clean step with none in flight");
  // Waiters of one sweep never meet those of the sweep after the next
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_head_valid |-> sweep_head.generation == finished || sweep_head.generation == started ||
      sweep_head.generation == started + 1'b1)
  else $error("sweep waiter of an unknown generation");
`endif

endmodule
