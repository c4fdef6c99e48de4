// Host reads of SGL pieces into chunk buffers. Each resolver context reads on
// its own AXI ID, and we keep per ID the queue of pieces issued on it, where
// every returning beat finds its piece at the head. A beat is rotated by its
// piece's shift and merged into the ID's partly built line, and a line is
// written only once all 64 bytes are in, because the buffer has no write mask.
// An error mark waits in the queue behind the pieces already issued, and its
// task is answered when the mark reaches the head, after their last beat. A
// range-list move may end inside a line, which is then written as it stands.
module cbg_sgl_host_read
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter type sgl_piece_t = cbg_sgl_pkg::sgl_piece_t,
    parameter type sgl_done_t = cbg_sgl_pkg::sgl_done_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t,
    parameter int unsigned Ctxs = SglCtxs,
    parameter logic [HostIdW-1:0] FirstId = SglDataFirstId
) (
    input logic clk,
    input logic rst_n,
    input logic [Ctxs-1:0] piece_valid,
    output logic [Ctxs-1:0] piece_ready,
    input sgl_piece_t piece[Ctxs],
    output logic ar_valid,
    input logic ar_ready,
    output haxi_ar_t ar,
    input logic r_valid,
    output logic r_ready,
    input haxi_r_t r,
    output logic cb_wr_valid,
    input logic cb_wr_ready,
    output cb_wr_req_t cb_wr,
    output logic done_valid,
    input logic done_ready,
    output sgl_done_t done,
    output logic idle
);

  localparam int unsigned CtxW = (Ctxs > 1) ? $clog2(Ctxs) : 1;
  localparam int unsigned LaneBytes = 4;
  localparam int unsigned Lanes = LineBytes / LaneBytes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BeatsW = 7;
  localparam int unsigned OffsetW = 12;
  localparam int unsigned PieceDepth = 4;
  localparam int unsigned PieceCountW = $clog2(PieceDepth + 1);
  localparam int unsigned LineDepth = 4;
  localparam int unsigned LineCountW = $clog2(LineDepth + 1);
  localparam int unsigned LanePositionW = OffsetW - $clog2(LaneBytes);

  typedef logic [CtxW-1:0] ctx_index_t;
  typedef logic [LaneW-1:0] lane_t;
  typedef logic [Lanes-1:0] lane_mask_t;
  typedef logic [BeatsW-1:0] beats_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [LanePositionW-1:0] lane_position_t;

  // Issued piece as its beats need it. Lanes are dwords of a 64-byte beat.
  typedef struct packed {
    logic    mark;
    status_t status;
    logic    last;
    logic    list;
    beats_t  beats;
    lane_t   first_lane;
    lane_t   last_lane;
    lane_t   shift;
    offset_t buf_offset;
  } issued_t;

  typedef struct packed {
    logic       write;
    logic       last;
    ctx_index_t ctx;
    tag_t       tag;
    status_t    status;
    buf_id_t    buf_id;
    line_idx_t  line;
    line_t      data;
  } line_entry_t;

  logic                             open;

  // Piece intake
  logic           [       Ctxs-1:0] piece_read;
  logic           [       Ctxs-1:0] intake_req;
  logic                             intake_gnt_valid;
  logic           [       Ctxs-1:0] intake_gnt;
  ctx_index_t                       intake_ctx;
  sgl_piece_t                       intake_piece;
  logic                             intake_accept;
  logic           [            5:0] last_byte;
  issued_t                          intake_issued;
  haxi_ar_t                         intake_ar;
  logic                             ar_fifo_ready;
  logic           [            1:0] ar_count;

  // Issued pieces per ID
  logic           [       Ctxs-1:0] queue_room;
  logic           [       Ctxs-1:0] queue_valid;
  logic           [       Ctxs-1:0] queue_pop;
  issued_t                          queue_head       [Ctxs];
  logic           [PieceCountW-1:0] queue_count      [Ctxs];
  logic           [       Ctxs-1:0] queue_empty;
  tag_t                             ctx_tag          [Ctxs];
  buf_id_t                          ctx_buf_id       [Ctxs];
  beats_t                           beat_count       [Ctxs];
  logic           [       Ctxs-1:0] ctx_error;

  // Beat and mark stage
  logic           [       Ctxs-1:0] mark_head;
  logic                             mark_any;
  ctx_index_t                       mark_ctx;
  logic                             line_room;
  logic                             take_beat;
  logic                             take_mark;
  ctx_index_t                       r_ctx;
  ctx_index_t                       s0_ctx;
  issued_t                          s0_head;
  beats_t                           s0_count;
  logic                             s0_last_beat;
  logic                             s0_error;
  logic                             s0_flush;

  // Line of a range-list move still in the partial line after its last beat
  logic           [       Ctxs-1:0] flush_want;
  logic           [       Ctxs-1:0] flush_error;
  line_idx_t                        flush_line       [Ctxs];

  // Rotate stage
  logic                             s1_valid;
  ctx_index_t                       s1_ctx;
  logic                             s1_mark;
  logic                             s1_error;
  logic                             s1_task_last;
  logic                             s1_first;
  logic                             s1_last_beat;
  issued_t                          s1_issued;
  beats_t                           s1_count;
  tag_t                             s1_tag;
  buf_id_t                          s1_buf_id;
  line_t                            s1_data;
  lane_t                            s1_low;
  lane_t                            s1_high;
  logic           [        LaneW:0] s1_lanes_used;
  lane_t                            s1_fill;
  logic           [        LaneW:0] s1_fill_end;
  logic                             s1_full;
  logic                             s1_wrap;
  logic                             s1_end;
  logic                             s1_flush;
  line_idx_t                        s1_flush_line;
  logic                             s1_complete;
  lane_mask_t                       s1_mask;
  lane_position_t                   s1_position;
  line_idx_t                        s1_line;
  status_t                          s1_status;

  // Merge stage
  logic                             s2_valid;
  ctx_index_t                       s2_ctx;
  logic                             s2_mark;
  logic                             s2_complete;
  logic                             s2_task_last;
  logic                             s2_write;
  status_t                          s2_status;
  lane_mask_t                       s2_mask;
  line_idx_t                        s2_line;
  tag_t                             s2_tag;
  buf_id_t                          s2_buf_id;
  line_t                            s2_rotated;
  line_t                            partial_ram;
  line_t                            partial;
  line_t                            merged;
  line_t                            partial_next;
  logic                             wrote_valid;
  ctx_index_t                       wrote_ctx;
  line_t                            wrote_data;

  // Buffer writes and completions
  logic                             line_in_valid;
  logic                             line_in_ready;
  line_entry_t                      line_in;
  logic                             line_out_valid;
  logic                             line_out_ready;
  line_entry_t                      line_out;
  logic           [ LineCountW-1:0] line_count;
  logic                             done_fifo_ready;
  sgl_done_t                        done_in;
  logic           [            1:0] done_count;
  logic                             finish;

  // Rotate a beat left by whole dwords, so host lane l lands on lane l + shift
  function automatic line_t rotate_lanes(input line_t data, input lane_t shift);
    logic [2*LineW-1:0] joined;
    logic [LaneW:0] start;
    joined = {data, data};
    start  = (LaneW + 1)'(Lanes) - (LaneW + 1)'(shift);
    return joined[32*start+:LineW];
  endfunction

  cbg_port_open u_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (open)
  );

  // Piece intake, round robin over the contexts with a read piece
  for (genvar c = 0; c < int'(Ctxs); c++) begin : g_read
    assign piece_read[c] = piece_valid[c] &&
        (piece[c].op == DmaToBuffer || piece[c].op == DmaListToBuffer);
  end

  assign intake_req = open ? (piece_read & queue_room) : '0;

  cbg_rr_arb #(
      .Requesters(Ctxs)
  ) u_intake_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (intake_req),
      .hold     (1'b0),
      .accept   (intake_accept),
      .gnt_valid(intake_gnt_valid),
      .gnt      (intake_gnt),
      .gnt_index(intake_ctx)
  );

  assign intake_piece  = piece[intake_ctx];
  assign intake_accept = intake_gnt_valid && (intake_piece.error || ar_fifo_ready);
  assign piece_ready   = intake_accept ? intake_gnt : '0;

  always_comb begin
    logic [OffsetW:0] beat_end;
    beat_end = (OffsetW + 1)'(intake_piece.addr[5:0]) + intake_piece.length + (OffsetW + 1)'(LineBytes - 1);
    last_byte = intake_piece.addr[5:0] + intake_piece.length[5:0] - 6'd1;
    intake_issued = '0;
    intake_issued.mark = intake_piece.error;
    intake_issued.status = intake_piece.status;
    intake_issued.last = intake_piece.last;
    intake_issued.list = intake_piece.op == DmaListToBuffer;
    intake_issued.beats = beats_t'(beat_end >> 6);
    intake_issued.first_lane = intake_piece.addr[5:2];
    intake_issued.last_lane = last_byte[5:2];
    intake_issued.shift = intake_piece.buf_offset[5:2] - intake_piece.addr[5:2];
    intake_issued.buf_offset = intake_piece.buf_offset;

    intake_ar = '0;
    intake_ar.id = FirstId + HostIdW'(intake_ctx);
    intake_ar.addr = {intake_piece.addr[HostAddrW-1:6], 6'd0};
    intake_ar.len = 8'(intake_issued.beats - 1'b1);
  end

  // Address channel, one burst per piece
  cbg_fifo #(
      .payload_t(haxi_ar_t),
      .Depth    (2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (intake_accept && !intake_piece.error),
      .in_ready (ar_fifo_ready),
      .in_data  (intake_ar),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data (ar),
      .count    (ar_count)
  );

  // Issued pieces per ID, pushed when taken so that a beat always finds its piece
  for (genvar c = 0; c < int'(Ctxs); c++) begin : g_queue
    cbg_fifo #(
        .payload_t(issued_t),
        .Depth    (PieceDepth)
    ) u_pieces (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (intake_accept && intake_gnt[c]),
        .in_ready (queue_room[c]),
        .in_data  (intake_issued),
        .out_valid(queue_valid[c]),
        .out_ready(queue_pop[c]),
        .out_data (queue_head[c]),
        .count    (queue_count[c])
    );

    assign mark_head[c]   = (queue_valid[c] && queue_head[c].mark) || flush_want[c];
    assign queue_empty[c] = queue_count[c] == '0;
  end

  // The task of a context stays the same until its done is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(Ctxs); c++) begin
        ctx_tag[c]    <= '0;
        ctx_buf_id[c] <= '0;
      end
    end else if (intake_accept) begin
      ctx_tag[intake_ctx]    <= intake_piece.tag;
      ctx_buf_id[intake_ctx] <= intake_piece.buf_id;
    end
  end

  // Beats and marks. A mark at a queue head has no beat left ahead of it, and
  // takes the stage in place of a beat.
  always_comb begin
    mark_any = mark_head != '0;
    mark_ctx = '0;
    for (int c = int'(Ctxs) - 1; c >= 0; c--) begin
      if (mark_head[c]) mark_ctx = ctx_index_t'(c);
    end
  end

  assign line_room = 32'(line_count) + 32'(s1_valid) + 32'(s2_valid) < LineDepth;
  assign r_ready = open && line_room && !mark_any;
  assign take_beat = r_valid && r_ready;
  assign take_mark = open && line_room && mark_any;
  assign r_ctx = ctx_index_t'(r.id - FirstId);
  assign s0_ctx = mark_any ? mark_ctx : r_ctx;
  assign s0_head = queue_head[s0_ctx];
  assign s0_count = beat_count[s0_ctx];
  assign s0_last_beat = s0_count + 1'b1 == s0_head.beats;
  assign s0_flush = take_mark && flush_want[mark_ctx];
  assign s0_error = s0_flush ? flush_error[mark_ctx] :
      ctx_error[s0_ctx] || (take_beat && r.resp != 2'b00);

  always_comb begin
    queue_pop = '0;
    if ((take_mark && !s0_flush) || (take_beat && s0_last_beat)) queue_pop[s0_ctx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(Ctxs); c++) beat_count[c] <= '0;
      ctx_error <= '0;
    end else if (take_beat || take_mark) begin
      beat_count[s0_ctx] <= (take_mark || s0_last_beat) ? '0 : s0_count + 1'b1;
      ctx_error[s0_ctx]  <= s0_error && !(take_mark || (s0_last_beat && s0_head.last));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s1_ctx        <= '0;
      s1_mark       <= 1'b0;
      s1_flush      <= 1'b0;
      s1_flush_line <= '0;
      s1_error      <= 1'b0;
      s1_task_last  <= 1'b0;
      s1_first      <= 1'b0;
      s1_last_beat  <= 1'b0;
      s1_issued     <= '0;
      s1_count      <= '0;
      s1_tag        <= '0;
      s1_buf_id     <= '0;
    end else begin
      s1_valid <= take_beat || take_mark;
      if (take_beat || take_mark) begin
        s1_ctx        <= s0_ctx;
        s1_mark       <= take_mark && !s0_flush;
        s1_flush      <= s0_flush;
        s1_flush_line <= flush_line[s0_ctx];
        s1_error      <= s0_error;
        s1_task_last  <= take_mark || (s0_last_beat && s0_head.last);
        s1_first      <= s0_count == '0;
        s1_last_beat  <= s0_last_beat;
        s1_issued     <= s0_head;
        s1_count      <= s0_count;
        s1_tag        <= ctx_tag[s0_ctx];
        s1_buf_id     <= ctx_buf_id[s0_ctx];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) s1_data <= r.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_want  <= '0;
      flush_error <= '0;
      for (int c = 0; c < int'(Ctxs); c++) flush_line[c] <= '0;
    end else begin
      if (s0_flush) flush_want[mark_ctx] <= 1'b0;
      if (s1_valid && s1_task_last && !s1_end) begin
        flush_want[s1_ctx]  <= 1'b1;
        flush_error[s1_ctx] <= s1_error;
        flush_line[s1_ctx]  <= s1_line + 1'b1;
      end
    end
  end

  // Where the beat's bytes land in the line. A piece's first beat starts at
  // its buffer offset, and every later beat at the lane of its shift.
  always_comb begin
    s1_low = s1_first ? s1_issued.first_lane : '0;
    s1_high = s1_last_beat ? s1_issued.last_lane : lane_t'(Lanes - 1);
    s1_lanes_used = (LaneW + 1)'(s1_high) - (LaneW + 1)'(s1_low) + 1'b1;
    s1_fill = s1_first ? s1_issued.buf_offset[5:2] : s1_issued.shift;
    s1_fill_end = (LaneW + 1)'(s1_fill) + s1_lanes_used;
    s1_full = s1_fill_end[LaneW];
    s1_wrap = s1_full && s1_fill_end[LaneW-1:0] != '0;

    // The last beat of a range-list move can finish one line and start the
    // next, which then goes out as a flush of the partial line in a later
    // slot of this stage
    s1_end = s1_task_last && !(s1_issued.list && s1_wrap && !s1_mark && !s1_flush);
    s1_complete = s1_flush || ((s1_full || (s1_end && s1_issued.list)) && !s1_mark);
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      s1_mask[lane] = !s1_flush && (LaneW + 1)'(lane) >= (LaneW + 1)'(s1_fill) &&
          (s1_fill_end[LaneW] || (LaneW + 1)'(lane) < s1_fill_end);
    end
    s1_position = s1_issued.buf_offset[OffsetW-1:2];
    if (!s1_first) begin
      s1_position = s1_position + {s1_count[5:0], 4'd0} - lane_position_t'(s1_issued.first_lane);
    end
    s1_line = s1_flush ? s1_flush_line : s1_position[LanePositionW-1-:LineIdxW];

    // A mark's status wins over a read error earlier in the same task
    if (s1_mark) s1_status = s1_issued.status;
    else if (s1_error) s1_status = StsDataTransferError;
    else s1_status = StsSuccess;
  end

  // From a task's first failed beat on, its lines are dropped, because the
  // data of that beat is not the host's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid     <= 1'b0;
      s2_ctx       <= '0;
      s2_mark      <= 1'b0;
      s2_complete  <= 1'b0;
      s2_task_last <= 1'b0;
      s2_write     <= 1'b0;
      s2_status    <= '0;
      s2_mask      <= '0;
      s2_line      <= '0;
      s2_tag       <= '0;
      s2_buf_id    <= '0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_ctx       <= s1_ctx;
        s2_mark      <= s1_mark;
        s2_complete  <= s1_complete;
        s2_task_last <= s1_end;
        s2_write     <= s1_complete && !s1_error;
        s2_status    <= s1_status;
        s2_mask      <= s1_mask;
        s2_line      <= s1_line;
        s2_tag       <= s1_tag;
        s2_buf_id    <= s1_buf_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) s2_rotated <= rotate_lanes(s1_data, s1_issued.shift);
  end

  // Partly built line of each ID, read one cycle ahead of the merge
  cbg_ram_1r1w #(
      .Depth    (Ctxs),
      .Width    (LineW),
      .OutputReg(1'b0)
  ) u_partial (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (s2_valid && !s2_mark),
      .wr_addr(s2_ctx),
      .wr_data(partial_next),
      .rd_en  (s1_valid),
      .rd_addr(s1_ctx),
      .rd_data(partial_ram)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrote_valid <= 1'b0;
      wrote_ctx   <= '0;
    end else begin
      wrote_valid <= s2_valid && !s2_mark;
      wrote_ctx   <= s2_ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && !s2_mark) wrote_data <= partial_next;
  end

  // A beat read its partial line in the cycle the previous beat of its ID
  // wrote it, so that read is replaced by the copy of the write.
  assign partial = (wrote_valid && wrote_ctx == s2_ctx) ? wrote_data : partial_ram;

  always_comb begin
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      merged[32*lane+:32] = s2_mask[lane] ? s2_rotated[32*lane+:32] : partial[32*lane+:32];
    end
    partial_next = s2_complete ? s2_rotated : merged;
  end

  // Finished lines, and the last entry of every task
  assign line_in_valid  = s2_valid && (s2_complete || s2_task_last);
  assign line_in.write  = s2_write;
  assign line_in.last   = s2_task_last;
  assign line_in.ctx    = s2_ctx;
  assign line_in.tag    = s2_tag;
  assign line_in.status = s2_status;
  assign line_in.buf_id = s2_buf_id;
  assign line_in.line   = s2_line;
  assign line_in.data   = merged;

  cbg_fifo #(
      .payload_t(line_entry_t),
      .Depth    (LineDepth)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_in_valid),
      .in_ready (line_in_ready),
      .in_data  (line_in),
      .out_valid(line_out_valid),
      .out_ready(line_out_ready),
      .out_data (line_out),
      .count    (line_count)
  );

  // Buffer writes and completions
  assign cb_wr_valid = line_out_valid && line_out.write && (!line_out.last || done_fifo_ready);
  assign cb_wr.buf_id = line_out.buf_id;
  assign cb_wr.line = line_out.line;
  assign cb_wr.data = line_out.data;
  assign line_out_ready = (!line_out.last || done_fifo_ready) && (!line_out.write || cb_wr_ready);
  assign finish = line_out_valid && line_out_ready && line_out.last;

  always_comb begin
    done_in        = '0;
    done_in.ctx    = line_out.ctx;
    done_in.tag    = line_out.tag;
    done_in.status = line_out.status;
  end

  cbg_fifo #(
      .payload_t(sgl_done_t),
      .Depth    (2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (finish),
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
      idle <= queue_empty == '1 && ar_count == '0 && !s1_valid && !s2_valid && line_count == '0 &&
          done_count == '0 && flush_want == '0;
  end

  // Fields the data path does not need
  logic unused_fields;
  assign unused_fields = ^{
    intake_piece.ns,
    intake_piece.bucket,
    intake_piece.addr[1:0],
    last_byte[1:0],
    r.last,
    s1_issued.mark,
    s1_issued.last,
    s1_issued.beats,
    s1_count[BeatsW-1]
  };

`ifndef SYNTHESIS
  // Pieces
  // We compare the offered piece with a copy taken one cycle earlier, because
  // $stable on an element of the piece array is mis-sampled in Verilator.
  for (genvar c = 0; c < int'(Ctxs); c++) begin : g_piece_check
    logic       waiting_q;
    sgl_piece_t offered_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waiting_q <= 1'b0;
      else waiting_q <= piece_read[c] && !piece_ready[c];
    end

    always_ff @(posedge clk) offered_q <= piece[c];

    assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> piece_valid[c] && piece[c] == offered_q)
    else $error("read piece changed before it was taken");
    assert property (@(posedge clk) disable iff (!rst_n) piece_ready[c] |-> piece_read[c])
    else $error("ready for a piece that is not a read");
  end
  assert property (@(posedge clk) disable iff (!rst_n) intake_accept && !intake_piece.error |->
      !intake_piece.bucket && intake_piece.length >= 13'd4 && intake_piece.length <= 13'd4096 &&
      intake_piece.length[1:0] == '0 && intake_piece.addr[1:0] == '0 &&
      intake_piece.buf_offset[1:0] == '0 &&
      {1'b0, intake_piece.addr[11:0]} + intake_piece.length <= 13'd4096)
  else $error("piece shape out of range");
  assert property (@(posedge clk) disable iff (!rst_n) intake_accept && intake_piece.error |->
      intake_piece.last)
  else $error("error mark without last");

  // Beats
  assert property (@(posedge clk) disable iff (!rst_n) take_beat |->
      32'(r.id) >= 32'(FirstId) && 32'(r.id) < 32'(FirstId) + Ctxs)
  else $error("read data for an ID of another engine");
  assert property (@(posedge clk) disable iff (!rst_n) take_beat |-> queue_valid[r_ctx] &&
      !queue_head[r_ctx].mark)
  else $error("read data with no piece issued on its ID");
  assert property (@(posedge clk) disable iff (!rst_n) take_beat |-> r.last == s0_last_beat)
  else $error("read last out of place");
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_task_last && !s1_mark && !s1_flush && !s1_issued.list |-> s1_full)
  else $error("task ends inside a line");
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_task_last && !s1_end |-> !flush_want[s1_ctx])
  else $error("second flush of one context");
  assert property (@(posedge clk) disable iff (!rst_n) s0_flush |-> !queue_valid[mark_ctx])
  else $error("flush with a piece issued on its context");
  assert property (@(posedge clk) disable iff (!rst_n) line_in_valid |-> line_in_ready)
  else $error("line FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> done_fifo_ready)
  else $error("done FIFO overflow");

  // Outputs held until taken
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("read address changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) cb_wr_valid && !cb_wr_ready |=> cb_wr_valid && $stable(
      cb_wr
  ))
  else $error("buffer write changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid && $stable(
      done
  ))
  else $error("done changed before it was taken");
`endif

endmodule
