// Walks the SGL of a task at DMA time and emits its host pieces in buffer
// order. Requests wait in per-namespace queues and start on one of Ctxs
// contexts, each holding a cursor, a two-beat window of the list and a small
// piece FIFO. One step shared by all contexts takes the next descriptor from
// the window or emits a piece, or both, and each context gets a step every
// second cycle while its list reads run ahead on its own ID.
module cbg_sgl_resolve
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type sgl_req_t = cbg_sgl_pkg::sgl_req_t,
    parameter type sgl_piece_t = cbg_sgl_pkg::sgl_piece_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter int unsigned Ctxs = SglCtxs,
    parameter logic [HostIdW-1:0] FirstId = SglListFirstId,
    parameter int unsigned CtxPerNs = Ctxs / 2,
    parameter int unsigned Reserve = 2
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    output logic req_ready,
    input sgl_req_t req,
    output logic [Ctxs-1:0] piece_valid,
    input logic [Ctxs-1:0] piece_ready,
    output sgl_piece_t piece[Ctxs],
    input logic [1:0] release_valid,
    input sgl_ctx_t release_ctx[2],
    output logic ar_valid,
    input logic ar_ready,
    output haxi_ar_t ar,
    input logic r_valid,
    input haxi_r_t r,
    output logic idle
);

  localparam int unsigned CtxW = (Ctxs > 1) ? $clog2(Ctxs) : 1;
  // One waiting entry per tag, and one per namespace for its range-list move
  localparam int unsigned EntryW = $clog2(Cfg.NumTags) + 1;
  localparam int unsigned NsCountW = $clog2(Ctxs + 1);
  localparam int unsigned BeatW = HostAddrW - 6;
  localparam int unsigned DescCountW = $clog2(SglTaskDescBound + 1);
  localparam int unsigned FifoCountW = $clog2(3);
  localparam int unsigned TaskBytesW = 13;
  localparam int unsigned BufOffsetW = 12;
  localparam int unsigned IdentifierW = 8;
  localparam int unsigned DescBytesW = 32;
  localparam int unsigned Slots = 2;
  localparam int unsigned ReadCountW = $clog2(Slots + 1);
  localparam logic [DescCountW-1:0] Bound = DescCountW'(SglTaskDescBound);

  typedef enum logic [1:0] {
    CtxIdle,
    CtxStart,
    CtxRun,
    CtxFinish
  } ctx_state_e;

  typedef logic [BeatW-1:0] beat_t;
  typedef logic [TaskBytesW-1:0] task_bytes_t;
  typedef logic [BufOffsetW-1:0] buf_offset_t;
  typedef logic [IdentifierW-1:0] identifier_t;
  typedef logic [DescBytesW-1:0] desc_bytes_t;
  typedef logic [Slots-1:0] slot_mask_t;
  typedef logic [ReadCountW-1:0] read_count_t;

  // Context state as the step reads it, registered when the step is granted
  typedef struct packed {
    tag_t                  tag;
    ns_t                   ns;
    dma_op_e               op;
    buf_id_t               buf_id;
    task_bytes_t           remaining;
    buf_offset_t           buf_offset;
    logic                  fresh;
    identifier_t           fresh_type;
    desc_bytes_t           fresh_offset;
    logic                  desc_valid;
    logic                  bucket;
    host_addr_t            addr;
    desc_bytes_t           left;
    host_addr_t            next;
    logic [SegLeftW-1:0]   seg_left;
    logic [DescCountW-1:0] count;
    logic                  list_end;
    logic                  at_bound;
    logic                  pointer_misplaced;
    logic                  read_error;
  } step_operands_t;

  // Waiting store
  logic           [ Cfg.NumNs-1:0] head_ready;
  logic           [ Cfg.NumNs-1:0] start_req;
  logic                            start_gnt_valid;
  logic           [ Cfg.NumNs-1:0] start_gnt;
  ns_t                             start_ns;
  logic                            start_fire;
  logic                            store_empty;
  sgl_req_t                        store_data;
  logic                            load_valid;
  logic           [      CtxW-1:0] load_ctx;
  logic                            free_found;
  logic           [      CtxW-1:0] free_ctx;
  logic           [  NsCountW-1:0] ns_ctxs         [Cfg.NumNs];
  logic           [  NsCountW-1:0] free_ctxs;
  logic           [  NsCountW-1:0] free_next;
  logic           [ Cfg.NumNs-1:0] start_allowed;
  logic           [    EntryW-1:0] wait_entry;

  // Contexts
  ctx_state_e                      ctx_state       [     Ctxs];
  tag_t                            ctx_tag         [     Ctxs];
  ns_t                             ctx_ns          [     Ctxs];
  dma_op_e                         ctx_op          [     Ctxs];
  buf_id_t                         ctx_buf         [     Ctxs];
  task_bytes_t                     ctx_remaining   [     Ctxs];
  buf_offset_t                     ctx_buf_offset  [     Ctxs];
  logic                            ctx_fresh       [     Ctxs];
  identifier_t                     ctx_fresh_type  [     Ctxs];
  desc_bytes_t                     ctx_fresh_offset[     Ctxs];
  logic                            ctx_desc_valid  [     Ctxs];
  logic                            ctx_bucket      [     Ctxs];
  host_addr_t                      ctx_addr        [     Ctxs];
  desc_bytes_t                     ctx_left        [     Ctxs];
  host_addr_t                      ctx_next        [     Ctxs];
  logic           [  SegLeftW-1:0] ctx_seg_left    [     Ctxs];
  logic                            ctx_seg_last    [     Ctxs];
  logic           [DescCountW-1:0] ctx_count       [     Ctxs];

  // List window: beat b of a list sits in slot b[0], so a descriptor that
  // straddles two beats always finds them in different slots
  beat_t                           window_tag      [     Ctxs] [Slots];
  slot_mask_t                      window_valid    [     Ctxs];
  slot_mask_t                      window_pending  [     Ctxs];
  slot_mask_t                      window_error    [     Ctxs];
  logic                            window_oldest   [     Ctxs];
  read_count_t                     window_reads    [     Ctxs];
  logic           [     LineW-1:0] window_data     [    Slots];

  // Step
  logic           [      Ctxs-1:0] step_req;
  logic                            step_gnt_valid;
  logic           [      Ctxs-1:0] step_gnt;
  logic           [      CtxW-1:0] step_ctx;
  logic                            s1_valid;
  logic           [      CtxW-1:0] s1_ctx;
  logic           [      Ctxs-1:0] s1_gnt;
  step_operands_t                  s0_operands;
  step_operands_t                  s1_in;
  logic                            s1_push;
  sgl_piece_t                      s1_piece;
  logic           [      Ctxs-1:0] window_ready;
  logic           [      Ctxs-1:0] in_step;

  // List reads
  logic           [      Ctxs-1:0] ar_req;
  beat_t                           ar_beat         [     Ctxs];
  logic           [      Ctxs-1:0] ar_req_q;
  beat_t                           ar_beat_q       [     Ctxs];
  logic                            ar_gnt_valid;
  logic           [      Ctxs-1:0] ar_gnt;
  logic           [      CtxW-1:0] ar_gnt_index;
  logic                            ar_load;
  logic           [      CtxW-1:0] r_ctx;
  logic                            r_slot;

  // Piece FIFOs
  logic           [      Ctxs-1:0] fifo_in_ready;
  logic           [      Ctxs-1:0] fifo_valid;
  logic           [      Ctxs-1:0] fifo_ready;
  sgl_piece_t                      fifo_data       [     Ctxs];
  logic           [FifoCountW-1:0] fifo_count      [     Ctxs];

  // Intake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_ready <= 1'b0;
    else req_ready <= 1'b1;
  end

  assign wait_entry = (req.op == DmaListToBuffer) ? {1'b1, (EntryW - 1)'(req.rec.ns)} :
      {1'b0, (EntryW - 1)'(req.tag)};

  cbg_sgl_resolve_wait #(
      .Cfg      (Cfg),
      .payload_t(sgl_req_t)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid && req_ready),
      .push_ns   (req.rec.ns),
      .push_entry(wait_entry),
      .push_data (req),
      .head_ready(head_ready),
      .pop_valid (start_fire),
      .pop_ns    (start_ns),
      .pop_data  (store_data),
      .empty     (store_empty)
  );

  // Start: a namespace allowed by the context counts, and any free context
  assign start_req = head_ready & start_allowed;

  always_comb begin
    free_found = 1'b0;
    free_ctx   = '0;
    for (int c = int'(Ctxs) - 1; c >= 0; c--) begin
      if (ctx_state[c] == CtxIdle) begin
        free_found = 1'b1;
        free_ctx   = CtxW'(c);
      end
    end
  end

  cbg_rr_arb #(
      .Requesters(Cfg.NumNs),
      .HoldGrant (1'b0)
  ) u_start_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (start_req),
      .hold     (1'b0),
      .accept   (start_fire),
      .gnt_valid(start_gnt_valid),
      .gnt      (start_gnt),
      .gnt_index(start_ns)
  );

  assign start_fire = start_gnt_valid && free_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_ctx   <= '0;
    end else begin
      load_valid <= start_fire;
      load_ctx   <= free_ctx;
    end
  end

  // Context counts. A namespace that holds a context may take another only
  // while more than Reserve stay free after it, so namespaces stuck on slow
  // lists always leave contexts to the others. The rule is registered from the
  // next counts to keep the compares out of the start arbitration.
  assign free_next = free_ctxs - NsCountW'(start_fire) + NsCountW'(release_valid[0]) +
      NsCountW'(release_valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_ctxs <= NsCountW'(Ctxs);
    else free_ctxs <= free_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_allowed <= '1;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) ns_ctxs[ns] <= '0;
    end else begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        logic [NsCountW-1:0] count;
        count = ns_ctxs[ns];
        if (start_fire && start_gnt[ns]) count = count + 1'b1;
        for (int port = 0; port < 2; port++) begin
          if (release_valid[port] && ctx_ns[release_ctx[port]] == ns_t'(ns)) count = count - 1'b1;
        end
        ns_ctxs[ns] <= count;
        start_allowed[ns] <= count == '0 || (32'(count) < CtxPerNs && 32'(free_next) > Reserve + 1);
      end
    end
  end

  // Window lookups
  always_comb begin
    for (int c = 0; c < int'(Ctxs); c++) begin
      beat_t beat;
      logic  slot;
      logic  first_held;
      logic  second_held;
      logic  first_valid;
      logic  second_valid;
      logic  second_needed;
      logic  need_more;
      logic  listing;
      logic  first_wanted;
      logic  second_wanted;

      beat = ctx_next[c][HostAddrW-1:6];
      slot = beat[0];
      first_valid = window_tag[c][slot] == beat && window_valid[c][slot];
      second_valid = window_tag[c][!slot] == beat + 1'b1 && window_valid[c][!slot];
      first_held = window_tag[c][slot] == beat &&
          (window_valid[c][slot] || window_pending[c][slot]);
      second_held = window_tag[c][!slot] == beat + 1'b1 &&
          (window_valid[c][!slot] || window_pending[c][!slot]);
      window_ready[c] = first_valid && (ctx_next[c][5:3] != 3'd7 || second_valid);

      // The next beat holds part of the segment
      second_needed = ctx_seg_left[c] > SegLeftW'(4) ||
          ({ctx_seg_left[c][2:0], 4'd0} + 7'(ctx_next[c][5:0])) > 7'd64;

      // No read once the current descriptor covers the rest of the task
      need_more = !ctx_desc_valid[c] || ctx_left[c] < 32'(ctx_remaining[c]);
      listing = ctx_state[c] == CtxRun && !ctx_fresh[c] && need_more && ctx_seg_left[c] != '0 &&
          ctx_count[c] != Bound && !in_step[c];
      first_wanted = !first_held && !window_pending[c][slot];
      second_wanted = first_held && second_needed && !second_held && !window_pending[c][!slot];
      ar_req[c] = listing && (first_wanted || second_wanted);
      ar_beat[c] = first_wanted ? beat : beat + 1'b1;
    end
  end

  // Step select
  assign in_step = s1_valid ? s1_gnt : '0;

  always_comb begin
    for (int c = 0; c < int'(Ctxs); c++) begin
      logic progress;
      progress = ctx_desc_valid[c] || ctx_fresh[c] || ctx_seg_left[c] == '0 ||
          ctx_count[c] == Bound || window_ready[c];
      step_req[c] = ctx_state[c] == CtxRun && !in_step[c] && fifo_count[c] < FifoCountW'(2) &&
          progress;
    end
  end

  cbg_rr_arb #(
      .Requesters(Ctxs),
      .HoldGrant (1'b0)
  ) u_step_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (step_req),
      .hold     (1'b0),
      .accept   (step_gnt_valid),
      .gnt_valid(step_gnt_valid),
      .gnt      (step_gnt),
      .gnt_index(step_ctx)
  );

  always_comb begin
    logic [CtxW-1:0] c;
    logic            slot;
    c = step_ctx;
    slot = ctx_next[c][6];
    s0_operands.tag = ctx_tag[c];
    s0_operands.ns = ctx_ns[c];
    s0_operands.op = ctx_op[c];
    s0_operands.buf_id = ctx_buf[c];
    s0_operands.remaining = ctx_remaining[c];
    s0_operands.buf_offset = ctx_buf_offset[c];
    s0_operands.fresh = ctx_fresh[c];
    s0_operands.fresh_type = ctx_fresh_type[c];
    s0_operands.fresh_offset = ctx_fresh_offset[c];
    s0_operands.desc_valid = ctx_desc_valid[c];
    s0_operands.bucket = ctx_bucket[c];
    s0_operands.addr = ctx_addr[c];
    s0_operands.left = ctx_left[c];
    s0_operands.next = ctx_next[c];
    s0_operands.seg_left = ctx_seg_left[c];
    s0_operands.count = ctx_count[c];
    s0_operands.list_end = ctx_seg_left[c] == '0;
    s0_operands.at_bound = ctx_count[c] == Bound;
    s0_operands.pointer_misplaced = ctx_seg_left[c] != SegLeftW'(1) || ctx_seg_last[c];
    s0_operands.read_error = window_error[c][slot] ||
        (ctx_next[c][5:3] == 3'd7 && window_error[c][!slot]);
  end

  // No other writer touches a running context between grant and step, so
  // the registered operands stay current
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_ctx   <= '0;
      s1_gnt   <= '0;
      s1_in    <= '0;
    end else begin
      s1_valid <= step_gnt_valid;
      s1_ctx   <= step_ctx;
      s1_gnt   <= step_gnt;
      s1_in    <= s0_operands;
    end
  end

  // Window beats, one RAM per slot
  for (genvar slot = 0; slot < 2; slot++) begin : g_window
    cbg_ram_1r1w #(
        .Depth    (Ctxs),
        .Width    (LineW),
        .OutputReg(1'b0)
    ) u_beats (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (r_valid && r_slot == 1'(slot)),
        .wr_addr(r_ctx),
        .wr_data(r.data),
        .rd_en  (step_gnt_valid),
        .rd_addr(step_ctx),
        .rd_data(window_data[slot])
    );
  end

  // Step: take the next descriptor, emit a piece, or both
  logic                      s1_error;
  status_t                   s1_status;
  logic                      s1_emit;
  logic                      s1_last;
  task_bytes_t               s1_length;
  // The reserved bytes of a descriptor are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  sgl_desc_t                 s1_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_bytes_t               s1_offset;
  logic                      s1_segment;
  logic                      s1_data_desc;
  host_addr_t                s1_desc_addr;
  logic        [2*LineW-1:0] s1_pair;
  logic                      s1_take;
  host_addr_t                s1_source_addr;
  desc_bytes_t               s1_source_left;
  logic                      s1_source_bucket;

  always_comb begin
    logic              slot;
    logic        [3:0] desc_type;
    logic              bad_type;
    logic              bad_granularity;
    logic              bad_segment;
    task_bytes_t       room;

    slot = s1_in.next[6];

    // Descriptor from the window, or the cursor's own on the first step
    s1_pair = slot ? {window_data[0], window_data[1]} : {window_data[1], window_data[0]};
    if (s1_in.fresh) begin
      s1_desc          = '0;
      s1_desc.sgl_type = s1_in.fresh_type[7:4];
      s1_desc.subtype  = s1_in.fresh_type[3:0];
      s1_desc.length   = s1_in.left;
      s1_desc.addr     = s1_in.addr;
      s1_offset        = s1_in.fresh_offset;
      s1_desc_addr     = s1_in.addr + 64'(s1_in.fresh_offset);
    end else begin
      s1_desc      = sgl_desc_t'(s1_pair[{1'b0, s1_in.next[5:3], 6'd0}+:$bits(sgl_desc_t)]);
      s1_offset    = '0;
      s1_desc_addr = s1_desc.addr;
    end

    // Descriptor checks
    desc_type = s1_desc.sgl_type;
    s1_segment = desc_type == SglSegment || desc_type == SglLastSegment;
    s1_data_desc = desc_type == SglDataBlock;
    bad_type = s1_desc.subtype != SglSubAddress || desc_type > SglLastSegment ||
        (desc_type == SglBitBucket && (s1_in.op == DmaToBuffer || s1_in.op == DmaListToBuffer));
    bad_granularity = (s1_data_desc && (s1_desc.addr[1:0] != 2'd0 || s1_desc.length[1:0] != 2'd0)) ||
        (desc_type == SglBitBucket && s1_desc.length[1:0] != 2'd0);
    bad_segment = s1_segment && (s1_desc.addr[2:0] != 3'd0 || s1_desc.length[3:0] != 4'd0 ||
        s1_desc.length == '0 || (!s1_in.fresh && s1_in.pointer_misplaced));

    s1_take = !s1_in.desc_valid;
    s1_error = 1'b0;
    s1_status = StsSuccess;
    if (s1_take) begin
      s1_error = 1'b1;
      if (!s1_in.fresh && s1_in.list_end) s1_status = StsDataSglLength;
      else if (!s1_in.fresh && s1_in.at_bound) s1_status = StsInvalidSglCount;
      else if (!s1_in.fresh && s1_in.read_error) s1_status = StsDataTransferError;
      else if (bad_type) s1_status = StsSglTypeInvalid;
      else if (bad_granularity) s1_status = StsSglGranularity;
      else if (bad_segment) s1_status = StsInvalidSglSegment;
      else s1_error = 1'b0;
    end

    // A Data Block or Bit Bucket taken from the window gives its first piece
    // in the same step. The cursor's own descriptor waits a step, because its
    // offset would put a second adder in this path.
    s1_emit = s1_in.desc_valid ||
        (!s1_in.fresh && !s1_error && !s1_segment && s1_desc.length != '0);
    if (s1_in.desc_valid) begin
      s1_source_addr   = s1_in.addr;
      s1_source_left   = s1_in.left;
      s1_source_bucket = s1_in.bucket;
    end else begin
      s1_source_addr   = s1_desc.addr;
      s1_source_left   = s1_desc.length;
      s1_source_bucket = desc_type == SglBitBucket;
    end

    // Piece length: the descriptor's rest, the task's rest, and for host
    // memory the rest of the 4 KiB page
    room = task_bytes_t'(4096) - task_bytes_t'(s1_source_addr[11:0]);
    s1_length = (s1_source_left < desc_bytes_t'(s1_in.remaining)) ?
        task_bytes_t'(s1_source_left) : s1_in.remaining;
    if (!s1_source_bucket && room < s1_length) s1_length = room;
    s1_last             = s1_length == s1_in.remaining;

    s1_piece            = '0;
    s1_piece.tag        = s1_in.tag;
    s1_piece.ns         = s1_in.ns;
    s1_piece.op         = s1_in.op;
    s1_piece.buf_id     = s1_in.buf_id;
    s1_piece.buf_offset = s1_in.buf_offset;
    if (s1_error) begin
      s1_piece.last   = 1'b1;
      s1_piece.error  = 1'b1;
      s1_piece.status = s1_status;
    end else begin
      s1_piece.addr   = s1_source_bucket ? '0 : s1_source_addr;
      s1_piece.length = s1_length;
      s1_piece.bucket = s1_source_bucket;
      s1_piece.last   = s1_last;
      s1_piece.status = StsSuccess;
    end
    s1_push = s1_valid && (s1_emit || s1_error);
  end

  // List read issue
  cbg_rr_arb #(
      .Requesters(Ctxs),
      .HoldGrant (1'b0)
  ) u_ar_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ar_req_q & ~in_step),
      .hold     (1'b0),
      .accept   (ar_load),
      .gnt_valid(ar_gnt_valid),
      .gnt      (ar_gnt),
      .gnt_index(ar_gnt_index)
  );

  assign ar_load = ar_gnt_valid && (!ar_valid || ar_ready);

  // Requests are registered to keep the window compares off the address
  // path. A context just loaded or in the step sits out, because its
  // registered request may be stale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_req_q <= '0;
      for (int c = 0; c < int'(Ctxs); c++) ar_beat_q[c] <= '0;
    end else begin
      ar_req_q <= ar_req & ~(ar_load ? ar_gnt : '0);
      for (int c = 0; c < int'(Ctxs); c++) ar_beat_q[c] <= ar_beat[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar       <= '0;
    end else if (!ar_valid || ar_ready) begin
      ar_valid <= ar_gnt_valid;
      ar       <= '0;
      ar.id    <= FirstId + HostIdW'(ar_gnt_index);
      ar.addr  <= {ar_beat_q[ar_gnt_index], 6'd0};
      ar.len   <= 8'd0;
    end
  end

  assign r_ctx  = CtxW'(r.id - FirstId);
  assign r_slot = window_oldest[r_ctx];

  // Context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(Ctxs); c++) begin
        ctx_state[c]        <= CtxIdle;
        ctx_tag[c]          <= '0;
        ctx_ns[c]           <= '0;
        ctx_op[c]           <= DmaToBuffer;
        ctx_buf[c]          <= '0;
        ctx_remaining[c]    <= '0;
        ctx_buf_offset[c]   <= '0;
        ctx_fresh[c]        <= 1'b0;
        ctx_fresh_type[c]   <= '0;
        ctx_fresh_offset[c] <= '0;
        ctx_desc_valid[c]   <= 1'b0;
        ctx_bucket[c]       <= 1'b0;
        ctx_addr[c]         <= '0;
        ctx_left[c]         <= '0;
        ctx_next[c]         <= '0;
        ctx_seg_left[c]     <= '0;
        ctx_seg_last[c]     <= 1'b0;
        ctx_count[c]        <= '0;
        window_tag[c][0]    <= '0;
        window_tag[c][1]    <= '0;
        window_valid[c]     <= '0;
        window_pending[c]   <= '0;
        window_error[c]     <= '0;
        window_oldest[c]    <= 1'b0;
        window_reads[c]     <= '0;
      end
    end else begin
      for (int c = 0; c < int'(Ctxs); c++) begin
        logic returning;
        logic loading;
        logic slot;

        // Allocation and load from the waiting store
        if (start_fire && free_ctx == CtxW'(c)) ctx_state[c] <= CtxStart;
        if (load_valid && load_ctx == CtxW'(c)) begin
          ctx_state[c] <= CtxRun;
          ctx_tag[c] <= store_data.tag;
          ctx_ns[c] <= store_data.rec.ns;
          ctx_op[c] <= store_data.op;
          ctx_buf[c] <= store_data.buf_id;
          ctx_remaining[c] <= store_data.rec.length;
          ctx_buf_offset[c] <= {store_data.rec.first_line, 6'd0};
          ctx_fresh[c] <= 1'b1;
          ctx_fresh_type[c] <= {
            store_data.rec.cursor.desc.sgl_type, store_data.rec.cursor.desc.subtype
          };
          ctx_fresh_offset[c] <= store_data.rec.cursor.offset;
          ctx_desc_valid[c] <= 1'b0;
          ctx_addr[c] <= store_data.rec.cursor.desc.addr;
          ctx_left[c] <= store_data.rec.cursor.desc.length;
          ctx_next[c] <= store_data.rec.cursor.next;
          ctx_seg_left[c] <= store_data.rec.cursor.seg_left;
          ctx_seg_last[c] <= store_data.rec.cursor.seg_last;
          ctx_count[c] <= '0;
          window_valid[c] <= '0;
        end

        // Step result
        if (s1_valid && s1_ctx == CtxW'(c)) begin
          if (s1_error) begin
            ctx_state[c] <= CtxFinish;
          end else begin
            if (s1_take) begin
              ctx_fresh[c] <= 1'b0;
              if (!s1_in.fresh) ctx_count[c] <= s1_in.count + 1'b1;
              if (s1_segment) begin
                ctx_next[c]     <= s1_desc.addr;
                ctx_seg_left[c] <= SegLeftW'(s1_desc.length >> 4);
                ctx_seg_last[c] <= s1_desc.sgl_type == SglLastSegment;
              end else begin
                if (!s1_in.fresh) begin
                  ctx_next[c]     <= s1_in.next + 64'd16;
                  ctx_seg_left[c] <= s1_in.seg_left - 1'b1;
                end
                ctx_desc_valid[c] <= s1_desc.length != s1_offset;
                ctx_bucket[c]     <= s1_desc.sgl_type == SglBitBucket;
                ctx_addr[c]       <= s1_desc_addr;
                ctx_left[c]       <= s1_desc.length - s1_offset;
              end
            end
            if (s1_emit) begin
              ctx_addr[c]       <= s1_source_addr + 64'(s1_length);
              ctx_left[c]       <= s1_source_left - 32'(s1_length);
              ctx_bucket[c]     <= s1_source_bucket;
              ctx_remaining[c]  <= s1_in.remaining - s1_length;
              ctx_buf_offset[c] <= s1_in.buf_offset + 12'(s1_length);
              ctx_desc_valid[c] <= s1_source_left != 32'(s1_length);
              if (s1_last) ctx_state[c] <= CtxFinish;
            end
          end
        end

        // Release by the engines
        for (int port = 0; port < 2; port++) begin
          if (release_valid[port] && release_ctx[port] == sgl_ctx_t'(c)) ctx_state[c] <= CtxIdle;
        end

        // Window slots: a return lands in the older of the pending slots,
        // and a slot is reused only when nothing is pending on it
        returning = r_valid && r_ctx == CtxW'(c);
        loading = ar_load && ar_gnt[c];
        slot = ar_beat_q[c][0];
        if (returning) begin
          window_valid[c][window_oldest[c]]   <= 1'b1;
          window_pending[c][window_oldest[c]] <= 1'b0;
          window_error[c][window_oldest[c]]   <= r.resp != 2'b00;
        end
        if (loading) begin
          window_tag[c][slot]     <= ar_beat_q[c];
          window_valid[c][slot]   <= 1'b0;
          window_pending[c][slot] <= 1'b1;
          window_error[c][slot]   <= 1'b0;
        end
        window_reads[c] <= window_reads[c] + read_count_t'(loading) - read_count_t'(returning);
        if (loading &&
            (window_reads[c] == '0 || (window_reads[c] == read_count_t'(1) && returning))) begin
          window_oldest[c] <= slot;
        end else if (returning) begin
          window_oldest[c] <= !window_oldest[c];
        end
      end
    end
  end

  // Piece FIFOs. A last piece or error mark is held back until the context's
  // list reads have returned, so no read is outstanding once the task can be
  // answered.
  for (genvar c = 0; c < int'(Ctxs); c++) begin : g_pieces
    cbg_fifo #(
        .payload_t(sgl_piece_t),
        .Depth    (2)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (s1_push && s1_ctx == CtxW'(c)),
        .in_ready (fifo_in_ready[c]),
        .in_data  (s1_piece),
        .out_valid(fifo_valid[c]),
        .out_ready(fifo_ready[c]),
        .out_data (fifo_data[c]),
        .count    (fifo_count[c])
    );

    assign piece_valid[c] = fifo_valid[c] && !(fifo_data[c].last && window_reads[c] != '0);
    assign fifo_ready[c]  = piece_valid[c] && piece_ready[c];
    assign piece[c]       = fifo_data[c];
  end

  // Idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      logic busy;
      busy = !store_empty || ar_valid || load_valid || (req_valid && req_ready);
      for (int c = 0; c < int'(Ctxs); c++) begin
        busy = busy || ctx_state[c] != CtxIdle || window_reads[c] != '0;
      end
      idle <= !busy;
    end
  end

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("list read changed before it was accepted");
  for (genvar c = 0; c < int'(Ctxs); c++) begin : g_piece_checks
    // Compared with a registered copy, because Verilator's $stable misread
    // this unpacked element
    sgl_piece_t offered;
    sgl_piece_t offered_q;
    logic       waiting_q;

    assign offered = piece[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waiting_q <= 1'b0;
      else waiting_q <= piece_valid[c] && !piece_ready[c];
    end

    always_ff @(posedge clk) begin
      offered_q <= offered;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> piece_valid[c] && offered == offered_q)
    else $error("piece changed before it was taken");
    assert property (@(posedge clk) disable iff (!rst_n)
        piece_valid[c] && !piece[c].error |->
        piece[c].length != '0 && piece[c].length[1:0] == 2'd0 && piece[c].length <= 13'd4096)
    else $error("piece length out of range");
    assert property (@(posedge clk) disable iff (!rst_n)
        piece_valid[c] && !piece[c].error && !piece[c].bucket |->
        13'(piece[c].addr[11:0]) + piece[c].length <= 13'd4096)
    else $error("piece crosses a host page");
    assert property (@(posedge clk) disable iff (!rst_n)
        s1_push && s1_ctx == CtxW'(c) |-> fifo_in_ready[c])
    else $error("piece pushed into a full FIFO");
  end

  // List reads
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> r.id >= FirstId && r.id < FirstId + HostIdW'(Ctxs) && r.last)
  else $error("list read data on a foreign ID");
  logic r_expected;
  logic ar_walking;
  logic load_clean;

  assign r_expected = window_reads[r_ctx] != '0;
  assign ar_walking = ctx_state[ar_gnt_index] == CtxRun;
  assign load_clean = window_reads[load_ctx] == '0;

  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_expected)
  else $error("list read data with no read pending");
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> ar_walking)
  else $error("list read for a context that is not walking");

  // Requests and releases
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready |-> 32'(req.tag) < Cfg.NumTags && req.rec.length != '0)
  else $error("request tag or length out of range");
  for (genvar port = 0; port < 2; port++) begin : g_release_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[port] |-> ctx_state[release_ctx[port]] == CtxFinish &&
        (!fifo_valid[release_ctx[port]] || (fifo_count[release_ctx[port]] == FifoCountW'(1) &&
        fifo_ready[release_ctx[port]])))
    else $error("release of a context whose last piece was not taken");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      !(release_valid[0] && release_valid[1] && release_ctx[0] == release_ctx[1]))
  else $error("context released twice");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load_clean)
  else $error("context reused with list reads outstanding");

  // Segment addresses are qword aligned, and the window reads whole qwords
  for (genvar c = 0; c < int'(Ctxs); c++) begin : g_cursor_checks
    logic walking;
    assign walking = ctx_state[c] == CtxRun && !ctx_fresh[c] && ctx_seg_left[c] != '0;
    assert property (@(posedge clk) disable iff (!rst_n) walking |-> ctx_next[c][2:0] == 3'd0)
    else $error("list cursor not qword aligned");
  end

  // Namespace cap and reserve
  for (genvar ns = 0; ns < int'(Cfg.NumNs); ns++) begin : g_cap_checks
    assert property (@(posedge clk) disable iff (!rst_n) 32'(ns_ctxs[ns]) <= CtxPerNs)
    else $error("namespace holds more contexts than its cap");
    assert property (@(posedge clk) disable iff (!rst_n)
        start_fire && start_gnt[ns] && ns_ctxs[ns] != '0 |-> 32'(free_ctxs) > Reserve + 1)
    else $error("namespace took a second context out of the reserve");
  end

  logic [NsCountW-1:0] idle_ctxs;

  always_comb begin
    idle_ctxs = '0;
    for (int c = 0; c < int'(Ctxs); c++) idle_ctxs = idle_ctxs + NsCountW'(ctx_state[c] == CtxIdle);
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_ctxs == idle_ctxs)
  else $error("free context count out of step");
  for (genvar ns = 0; ns < int'(Cfg.NumNs); ns++) begin : g_allowed_checks
    assert property (@(posedge clk) disable iff (!rst_n) start_allowed[ns] == (ns_ctxs[ns] == '0 ||
        (32'(ns_ctxs[ns]) < CtxPerNs && 32'(free_ctxs) > Reserve + 1)))
    else $error("start rule out of step with the context counts");
  end
`endif

endmodule
