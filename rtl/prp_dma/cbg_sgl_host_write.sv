// Host writes of SGL pieces from chunk buffers, or of zeros. Every piece that
// is not a Bit Bucket becomes one INCR burst on its context's write ID, and a
// piece of any context can be taken in every cycle, so a context whose next
// piece is late never holds the others. Buffer lines are read ahead into a
// line FIFO, and each host beat joins two neighbouring lines at the piece's own
// shift. A task is answered once its last piece is taken and the write
// responses of all its bursts have returned.
module cbg_sgl_host_write
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter type sgl_piece_t = cbg_sgl_pkg::sgl_piece_t,
    parameter type sgl_done_t = cbg_sgl_pkg::sgl_done_t,
    parameter type haxi_aw_t = cbg_pkg::haxi_aw_t,
    parameter type haxi_w_t = cbg_pkg::haxi_w_t,
    parameter type haxi_b_t = cbg_pkg::haxi_b_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter int unsigned Ctxs = SglCtxs,
    parameter logic [HostIdW-1:0] FirstId = SglWriteFirstId
) (
    input logic clk,
    input logic rst_n,
    input logic [Ctxs-1:0] piece_valid,
    output logic [Ctxs-1:0] piece_ready,
    input sgl_piece_t piece[Ctxs],
    output logic aw_valid,
    input logic aw_ready,
    output haxi_aw_t aw,
    output logic w_valid,
    input logic w_ready,
    output haxi_w_t w,
    input logic b_valid,
    output logic b_ready,
    input haxi_b_t b,
    output logic cb_rd_valid,
    input logic cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input logic cb_rd_rsp_valid,
    input cb_rd_rsp_t cb_rd_rsp,
    output logic done_valid,
    input logic done_ready,
    output sgl_done_t done,
    output logic idle
);

  localparam int unsigned CtxWidth = (Ctxs > 1) ? $clog2(Ctxs) : 1;
  localparam int unsigned LineCountWidth = 7;
  localparam int unsigned SpanWidth = 14;
  localparam int unsigned BurstCountWidth = 11;
  localparam int unsigned AwFifoDepth = 4;
  localparam int unsigned BurstFifoDepth = 2;
  localparam int unsigned JobFifoDepth = 4;
  localparam int unsigned LineFifoDepth = 8;
  localparam int unsigned WFifoDepth = 2;
  localparam int unsigned DoneFifoDepth = 2;
  localparam int unsigned LineFifoCountWidth = $clog2(LineFifoDepth + 1);

  typedef logic [CtxWidth-1:0] ctx_index_t;
  typedef logic [LineCountWidth-1:0] lines_t;
  typedef logic [SpanWidth-1:0] span_t;
  typedef logic [BurstCountWidth-1:0] bursts_t;

  // What the beat assembly needs of one burst. The span runs from the first
  // host lane of the burst's first beat to the end of the piece.
  typedef struct packed {
    logic       zero;
    lines_t     lines;
    logic [5:0] shift;
    logic       preload;
    logic [5:0] start_lane;
    span_t      span;
  } beat_job_t;

  typedef struct packed {
    buf_id_t   buf_id;
    line_idx_t first_line;
    beat_job_t job;
  } burst_t;

  typedef struct packed {
    ctx_index_t  ctx;
    logic        zero;
    buf_id_t     buf_id;
    host_addr_t  addr;
    logic [12:0] length;
    logic [11:0] buf_offset;
  } stage_t;

  logic                                open;

  // Piece selection
  logic       [              Ctxs-1:0] piece_write;
  logic                                pick_valid;
  logic       [              Ctxs-1:0] pick;
  ctx_index_t                          pick_ctx;
  // A piece's namespace plays no part in its write
  /* verilator lint_off UNUSEDSIGNAL */
  sgl_piece_t                          picked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                picked_burst;
  logic                                take;

  // Burst set-up stage
  logic                                stage_valid;
  logic                                stage_free;
  logic                                stage_advance;
  stage_t                              stage;
  stage_t                              stage_in;
  haxi_aw_t                            aw_in;
  burst_t                              burst_in;
  logic                                aw_fifo_ready;
  logic       [                   2:0] aw_count;

  // Buffer reads
  logic                                burst_ready;
  logic                                burst_valid;
  burst_t                              burst_head;
  logic       [                   1:0] burst_count;
  logic                                burst_load;
  logic                                read_active;
  buf_id_t                             read_buf;
  line_idx_t                           read_line;
  lines_t                              read_left;
  logic                                read_accept;
  logic                                read_free;
  logic                                read_credit;
  logic       [LineFifoCountWidth-1:0] reads_in_flight;

  // Beat assembly
  logic                                job_ready;
  logic                                job_valid;
  beat_job_t                           job_head;
  logic       [                   2:0] job_count;
  logic                                line_ready;
  logic                                line_valid;
  line_t                               line_head;
  logic       [LineFifoCountWidth-1:0] line_count;
  logic                                line_pop;
  logic                                cur_valid;
  logic                                cur_zero;
  logic                                cur_loaded;
  logic       [                   5:0] cur_shift;
  logic       [                   5:0] cur_start_lane;
  lines_t                              cur_lines;
  span_t                               cur_left;
  logic                                cur_first;
  line_t                               low_line;
  logic                                preload_now;
  logic                                emit;
  logic                                consume;
  logic                                beat_last;
  logic                                finish;
  logic                                next_take;
  logic                                next_preload;
  haxi_w_t                             beat;
  logic                                wfifo_ready;
  logic       [                   1:0] wfifo_count;

  // Task accounting
  logic                                note_valid;
  ctx_index_t                          note_ctx;
  logic                                note_burst;
  logic                                note_last;
  logic                                note_error;
  status_t                             note_status;
  tag_t                                note_tag;
  logic       [              Ctxs-1:0] ctx_open;
  logic       [              Ctxs-1:0] ctx_closed;
  logic       [              Ctxs-1:0] ctx_marked;
  logic       [              Ctxs-1:0] ctx_b_error;
  tag_t                                ctx_tag         [Ctxs];
  status_t                             ctx_status      [Ctxs];
  bursts_t                             ctx_bursts      [Ctxs];
  logic       [              Ctxs-1:0] ctx_answer;
  ctx_index_t                          b_ctx;
  logic                                b_take;
  logic                                answer_valid;
  // The grant vector is read only by the arbiter's own checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [              Ctxs-1:0] answer_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_index_t                          answer_ctx;
  logic                                answer_push;
  logic                                done_fifo_ready;
  sgl_done_t                           done_in;
  logic       [                   1:0] done_count;

  cbg_port_open u_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (open)
  );

  // Piece selection
  for (genvar ctx = 0; ctx < int'(Ctxs); ctx++) begin : g_offer
    assign piece_write[ctx] = piece_valid[ctx] &&
        (piece[ctx].op == DmaToHost || piece[ctx].op == DmaZeroHost);
  end

  cbg_rr_arb #(
      .Requesters(Ctxs),
      .HoldGrant (1'b0)
  ) u_piece_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (piece_write),
      .hold     (1'b0),
      .accept   (take),
      .gnt_valid(pick_valid),
      .gnt      (pick),
      .gnt_index(pick_ctx)
  );

  // Bit Buckets and error marks only touch the task's own counters, so they
  // are taken even while the set-up stage is full.
  assign picked = piece[pick_ctx];
  assign picked_burst = !picked.error && !picked.bucket;
  assign take = open && pick_valid && (!picked_burst || stage_free);
  assign piece_ready = pick & {Ctxs{take}};

  // Burst set-up stage
  assign stage_advance = stage_valid && aw_fifo_ready && burst_ready;
  assign stage_free = !stage_valid || stage_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= 1'b0;
    else if (stage_free) stage_valid <= take && picked_burst;
  end

  always_comb begin
    stage_in.ctx = pick_ctx;
    stage_in.zero = picked.op == DmaZeroHost;
    stage_in.buf_id = picked.buf_id;
    stage_in.addr = picked.addr;
    stage_in.length = picked.length;
    stage_in.buf_offset = picked.buf_offset;
  end

  always_ff @(posedge clk) begin
    if (stage_free && take) stage <= stage_in;
  end

  always_comb begin
    span_t       line_span;
    logic  [5:0] host_lane;
    logic  [5:0] buf_lane;

    host_lane = stage.addr[5:0];
    buf_lane = stage.buf_offset[5:0];
    line_span = span_t'(buf_lane) + span_t'(stage.length);

    aw_in = '0;
    aw_in.id = FirstId + HostIdW'(stage.ctx);
    aw_in.addr = {stage.addr[HostAddrW-1:6], 6'd0};

    burst_in = '0;
    burst_in.buf_id = stage.buf_id;
    burst_in.first_line = stage.buf_offset[11:6];
    burst_in.job.zero = stage.zero;
    burst_in.job.shift = host_lane - buf_lane;
    burst_in.job.start_lane = host_lane;
    burst_in.job.span = span_t'(host_lane) + span_t'(stage.length);

    // Beat j of the burst takes buffer lines j and j + 1 of the piece when the
    // piece sits further into its first line than into its first beat
    if (!burst_in.job.zero) begin
      burst_in.job.lines   = lines_t'((line_span + span_t'(63)) >> 6);
      burst_in.job.preload = buf_lane > host_lane;
    end

    aw_in.len = 8'(((burst_in.job.span + span_t'(63)) >> 6) - span_t'(1));
  end

  cbg_fifo #(
      .payload_t(haxi_aw_t),
      .Depth    (AwFifoDepth)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_advance),
      .in_ready (aw_fifo_ready),
      .in_data  (aw_in),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data (aw),
      .count    (aw_count)
  );

  cbg_fifo #(
      .payload_t(burst_t),
      .Depth    (BurstFifoDepth)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_advance),
      .in_ready (burst_ready),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_load),
      .out_data (burst_head),
      .count    (burst_count)
  );

  // Buffer reads. Read data cannot be held back, so a line is read only while
  // the line FIFO has room for it beside the reads already in flight.
  assign read_credit = 32'(reads_in_flight) + 32'(line_count) < LineFifoDepth;
  assign cb_rd_valid = read_active && read_credit;
  assign cb_rd.buf_id = read_buf;
  assign cb_rd.line = read_line;
  assign read_accept = cb_rd_valid && cb_rd_ready;
  assign read_free = !read_active || (read_accept && read_left == lines_t'(1));
  assign burst_load = burst_valid && job_ready && read_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active     <= 1'b0;
      read_buf        <= '0;
      read_line       <= '0;
      read_left       <= '0;
      reads_in_flight <= '0;
    end else begin
      reads_in_flight <= reads_in_flight + LineFifoCountWidth'(read_accept) -
          LineFifoCountWidth'(cb_rd_rsp_valid);
      if (burst_load) begin
        read_active <= !burst_head.job.zero;
        read_buf    <= burst_head.buf_id;
        read_line   <= burst_head.first_line;
        read_left   <= burst_head.job.lines;
      end else if (read_accept) begin
        read_line <= read_line + 1'b1;
        read_left <= read_left - 1'b1;
        if (read_left == lines_t'(1)) read_active <= 1'b0;
      end
    end
  end

  cbg_fifo #(
      .payload_t(beat_job_t),
      .Depth    (JobFifoDepth)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_load),
      .in_ready (job_ready),
      .in_data  (burst_head.job),
      .out_valid(job_valid),
      .out_ready(next_take),
      .out_data (job_head),
      .count    (job_count)
  );

  cbg_fifo #(
      .payload_t(line_t),
      .Depth    (LineFifoDepth)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cb_rd_rsp_valid),
      .in_ready (line_ready),
      .in_data  (cb_rd_rsp.data),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_head),
      .count    (line_count)
  );

  // Beat assembly. The first line of a preloading piece is loaded while the
  // last beat of the piece before is sent, when that beat takes no line, so
  // pieces of one beat or more follow each other without a gap.
  assign preload_now = cur_valid && !cur_loaded && line_valid;
  assign emit = cur_valid && cur_loaded && wfifo_ready && (cur_lines == '0 || line_valid);
  assign consume = emit && cur_lines != '0;
  assign beat_last = cur_left <= span_t'(LineBytes);
  assign finish = emit && beat_last;
  assign next_take = job_valid && (!cur_valid || finish);
  assign next_preload = next_take && job_head.preload && line_valid && !consume;
  assign line_pop = preload_now || consume || next_preload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid      <= 1'b0;
      cur_zero       <= 1'b0;
      cur_loaded     <= 1'b0;
      cur_shift      <= '0;
      cur_start_lane <= '0;
      cur_lines      <= '0;
      cur_left       <= '0;
      cur_first      <= 1'b0;
    end else if (next_take) begin
      cur_valid      <= 1'b1;
      cur_zero       <= job_head.zero;
      cur_loaded     <= !job_head.preload || next_preload;
      cur_shift      <= job_head.shift;
      cur_start_lane <= job_head.start_lane;
      cur_lines      <= job_head.lines - lines_t'(next_preload);
      cur_left       <= job_head.span;
      cur_first      <= 1'b1;
    end else if (finish) begin
      cur_valid <= 1'b0;
    end else if (preload_now) begin
      cur_loaded <= 1'b1;
      cur_lines  <= cur_lines - 1'b1;
    end else if (emit) begin
      cur_first <= 1'b0;
      cur_left  <= cur_left - span_t'(LineBytes);
      if (consume) cur_lines <= cur_lines - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_pop) low_line <= line_head;
  end

  always_comb begin
    logic [  2*LineW-1:0] joined;
    logic [          5:0] start_lane;
    logic [LineBytes-1:0] lower;
    logic [LineBytes-1:0] upper;

    // Host lane l of a beat is byte 64 - shift + l of the two joined lines
    joined = {line_head, low_line};
    beat = '0;
    beat.data = joined[{7'd64-{1'b0, cur_shift}, 3'd0}+:LineW];

    start_lane = cur_first ? cur_start_lane : 6'd0;
    lower = {LineBytes{1'b1}} << start_lane;
    upper = beat_last ? ~({LineBytes{1'b1}} << cur_left[6:0]) : '1;
    beat.strb = lower & upper;
    beat.last = beat_last;

    // Lanes outside the piece carry zeros, not another task's bytes
    for (int lane = 0; lane < int'(LineBytes); lane++) begin
      if (!beat.strb[lane] || cur_zero) beat.data[8*lane+:8] = 8'd0;
    end
  end

  cbg_fifo #(
      .payload_t(haxi_w_t),
      .Depth    (WFifoDepth)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (wfifo_ready),
      .in_data  (beat),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w),
      .count    (wfifo_count)
  );

  // Task accounting. A taken piece is noted in a register first and counted
  // against its task in the next cycle, which keeps the piece inputs off the
  // counters' adders.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid  <= 1'b0;
      note_ctx    <= '0;
      note_burst  <= 1'b0;
      note_last   <= 1'b0;
      note_error  <= 1'b0;
      note_status <= '0;
      note_tag    <= '0;
    end else begin
      note_valid  <= take;
      note_ctx    <= pick_ctx;
      note_burst  <= picked_burst;
      note_last   <= picked.last;
      note_error  <= picked.error;
      note_status <= picked.status;
      note_tag    <= picked.tag;
    end
  end

  assign b_ready = open;
  assign b_take  = b_valid && b_ready;
  assign b_ctx   = ctx_index_t'(b.id - FirstId);

  for (genvar ctx = 0; ctx < int'(Ctxs); ctx++) begin : g_answer
    assign ctx_answer[ctx] = ctx_closed[ctx] && ctx_bursts[ctx] == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open    <= '0;
      ctx_closed  <= '0;
      ctx_marked  <= '0;
      ctx_b_error <= '0;
      for (int ctx = 0; ctx < int'(Ctxs); ctx++) begin
        ctx_tag[ctx]    <= '0;
        ctx_status[ctx] <= '0;
        ctx_bursts[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < int'(Ctxs); ctx++) begin
        ctx_bursts[ctx] <= ctx_bursts[ctx] +
            bursts_t'(note_valid && note_burst && note_ctx == ctx_index_t'(ctx)) -
            bursts_t'(b_take && b_ctx == ctx_index_t'(ctx));
        if (answer_push && answer_ctx == ctx_index_t'(ctx)) begin
          ctx_open[ctx]    <= 1'b0;
          ctx_closed[ctx]  <= 1'b0;
          ctx_marked[ctx]  <= 1'b0;
          ctx_b_error[ctx] <= 1'b0;
        end else begin
          if (note_valid && note_ctx == ctx_index_t'(ctx)) begin
            ctx_open[ctx] <= 1'b1;
            ctx_tag[ctx]  <= note_tag;
            if (note_last) ctx_closed[ctx] <= 1'b1;
            if (note_error) begin
              ctx_marked[ctx] <= 1'b1;
              ctx_status[ctx] <= note_status;
            end
          end
          if (b_take && b_ctx == ctx_index_t'(ctx) && b.resp != 2'b00) ctx_b_error[ctx] <= 1'b1;
        end
      end
    end
  end

  cbg_rr_arb #(
      .Requesters(Ctxs)
  ) u_answer_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ctx_answer),
      .hold     (1'b0),
      .accept   (answer_push),
      .gnt_valid(answer_valid),
      .gnt      (answer_gnt),
      .gnt_index(answer_ctx)
  );

  assign answer_push = answer_valid && done_fifo_ready;

  always_comb begin
    done_in = '0;
    done_in.ctx = answer_ctx;
    done_in.tag = ctx_tag[answer_ctx];
    if (ctx_marked[answer_ctx]) done_in.status = ctx_status[answer_ctx];
    else if (ctx_b_error[answer_ctx]) done_in.status = StsDataTransferError;
    else done_in.status = StsSuccess;
  end

  cbg_fifo #(
      .payload_t(sgl_done_t),
      .Depth    (DoneFifoDepth)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (answer_push),
      .in_ready (done_fifo_ready),
      .in_data  (done_in),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      .count    (done_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle <= 1'b1;
    else
      idle <= !note_valid && ctx_open == '0 && !stage_valid && aw_count == '0 && burst_count == '0 &&
          !read_active && reads_in_flight == '0 && job_count == '0 && line_count == '0 &&
          !cur_valid && wfifo_count == '0 && done_count == '0;
  end

`ifndef SYNTHESIS
  // Piece stream
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !ctx_closed[pick_ctx] && !(note_valid && note_last && note_ctx == pick_ctx))
  else $error("piece taken after its task's last piece");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && picked_burst |-> picked.length >= 13'd4 && picked.length <= 13'd4096 &&
      picked.length[1:0] == 2'b00 && picked.addr[1:0] == 2'b00 &&
      {1'b0, picked.addr[11:0]} + picked.length <= 13'd4096)
  else $error("piece shape outside the rules");
  for (genvar ctx = 0; ctx < int'(Ctxs); ctx++) begin : g_piece_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        piece_valid[ctx] && piece[ctx].op != DmaToBuffer && !piece_ready[ctx] |=> piece_valid[ctx])
    else $error("piece withdrawn before it was taken");
  end

  // Buffer reads and lines
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_rsp_valid |-> line_ready)
  else $error("line FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_rsp_valid |-> reads_in_flight != '0)
  else $error("buffer read data without a read");
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_rd_valid && !cb_rd_ready |=> cb_rd_valid && $stable(
      cb_rd
  ))
  else $error("buffer read withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) line_pop |-> line_valid)
  else $error("line taken from an empty FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> wfifo_ready)
  else $error("W FIFO overflow");

  // Write responses and answers
  assert property (@(posedge clk) disable iff (!rst_n)
      b_take |-> b.id >= FirstId && 32'(b.id - FirstId) < Ctxs)
  else $error("write response outside the engine's IDs");
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> ctx_bursts[b_ctx] != '0)
  else $error("write response with no burst outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_push |-> !(note_valid && note_ctx == answer_ctx))
  else $error("piece counted for a task being answered");
`endif

endmodule
