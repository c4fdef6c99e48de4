// LZ4 sequence writer. Each sequence from the match finder is sized first,
// and one that would take the block past 3,584 bytes ends the task as raw.
// Otherwise the token and literal length, the literals (16 bytes a cycle
// from the writer's own copy of the chunk) and the offset and match length
// are emitted as pieces of up to 16 bytes, which a packer gathers into
// 64-byte lines of the output RAM.
module cbg_lz4_writer
  import cbg_lz4_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               load_valid,
    input cbg_pkg::line_idx_t load_line,
    input cbg_pkg::line_t     load_data,

    input logic start,

    input  logic seq_valid,
    output logic seq_ready,
    input  seq_t seq,

    output logic                           done,
    output logic                           overflow,
    output logic              [OutLineW:0] out_lines,
    output cbg_pkg::lz4_len_t              out_length,

    input  logic                          wb_rd_en,
    input  logic           [OutLineW-1:0] wb_rd_line,
    output cbg_pkg::line_t                wb_rd_data
);

  localparam int unsigned PieceLenW = 5;
  localparam int unsigned PipeStages = 3;
  localparam int unsigned FillW = 6;
  localparam int unsigned HeadCap = 15;
  localparam int unsigned TrailCap = 13;
  localparam int unsigned LenNibble = 15;
  localparam int unsigned RunByte = 255;
  localparam int unsigned MaxRuns = 16;
  localparam int unsigned SizeW = 14;

  typedef logic [PieceLenW-1:0] piece_len_t;
  typedef logic [SizeW-1:0] size_t;
  typedef logic [FillW-1:0] fill_t;

  typedef struct packed {
    logic       valid;
    logic       literal;
    piece_len_t count;
    piece_t     bytes;
  } piece_rec_t;

  typedef enum logic [2:0] {
    WrIdle,
    WrNext,
    WrHead,
    WrLiteral,
    WrTrail,
    WrFlush,
    WrDone
  } writer_state_e;

  writer_state_e                             state_q;
  logic                                      overflow_q;
  size_t                                     issued_q;
  seq_t                                      cur_q;
  count_t                                    run_q;
  logic                                      run_first_q;
  pos_t                                      lit_addr_q;
  count_t                                    lit_left_q;
  logic           [$clog2(PipeStages+1)-1:0] drain_q;

  logic                                      fifo_valid;
  logic           [  $clog2(SeqSlots+1)-1:0] fifo_count;
  logic                                      fifo_pop;
  seq_t                                      fifo_seq;
  size_t                                     seq_size;

  piece_rec_t                                piece;
  piece_rec_t                                pipe_q          [1:PipeStages];
  piece_t                                    w_rd_data;
  piece_t                                    pack_bytes;
  piece_len_t                                pack_count;
  logic                                      pack_valid;

  cbg_pkg::line_t                            line_q;
  fill_t                                     fill_q;
  logic           [              OutLineW:0] line_index_q;
  logic           [                 FillW:0] fill_sum;
  cbg_pkg::line_t                            line_merged;
  cbg_pkg::line_t                            line_spill;
  logic                                      line_write;
  cbg_pkg::line_t                            line_write_data;
  logic                                      flush_write;

  // Count of 255 bytes a length of remainder r needs, up to cap
  function automatic piece_len_t run_count(input count_t remainder, input int unsigned cap);
    piece_len_t result;
    result = '0;
    for (int k = 1; k <= int'(MaxRuns); k++) begin
      if (k <= int'(cap) && remainder >= count_t'(k * RunByte)) result = piece_len_t'(k);
    end
    return result;
  endfunction

  // Extra length bytes of a length field beyond its nibble
  function automatic size_t extra_bytes(input count_t length);
    if (length < count_t'(LenNibble)) return '0;
    return size_t'(run_count(length - count_t'(LenNibble), MaxRuns)) + size_t'(1);
  endfunction

  // Waiting sequences
  cbg_fifo #(
      .payload_t(seq_t),
      .Depth    (SeqSlots)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_valid),
      .in_ready (seq_ready),
      .in_data  (seq),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_seq),
      .count    (fifo_count)
  );

  // Size of the next sequence
  assign seq_size = size_t'(1) + extra_bytes(
      fifo_seq.lit_len
  ) + size_t'(fifo_seq.lit_len) + (fifo_seq.last ? size_t'(0) : size_t'(2) + extra_bytes(
      fifo_seq.match_len - count_t'(MinMatch)
  ));

  assign fifo_pop = fifo_valid && ((state_q == WrIdle) || (state_q == WrNext));

  // Pieces
  always_comb begin
    count_t      match_field;
    piece_len_t  runs;
    logic        run_ends;
    int unsigned prefix;
    piece = '0;
    match_field = cur_q.match_len - count_t'(MinMatch);
    runs = '0;
    run_ends = 1'b0;
    prefix = 0;
    case (state_q)
      WrHead, WrTrail: begin
        if (run_first_q) begin
          if (state_q == WrHead) begin
            piece.bytes[7:0] = {
              (cur_q.lit_len < count_t'(LenNibble)) ? 4'(cur_q.lit_len) : 4'hF,
              (cur_q.last || match_field >= count_t'(LenNibble)) ? (cur_q.last ? 4'h0 : 4'hF)
                  : 4'(match_field)
            };
            prefix = 1;
          end else begin
            piece.bytes[15:0] = 16'(cur_q.offset);
            prefix = 2;
          end
        end
        if (run_q != '1) begin
          runs = run_count(run_q, (run_first_q && state_q == WrTrail) ? TrailCap : HeadCap);
          run_ends = runs != piece_len_t'((run_first_q && state_q == WrTrail) ? TrailCap : HeadCap);
          for (int i = 0; i < int'(PieceBytes); i++) begin
            if (i >= prefix && i < prefix + int'(runs)) piece.bytes[8*i+:8] = 8'(RunByte);
            if (run_ends && i == prefix + int'(runs)) begin
              piece.bytes[8*i+:8] = 8'(run_q - count_t'(runs) * count_t'(RunByte));
            end
          end
        end else begin
          run_ends = 1'b1;
        end
        piece.valid = 1'b1;
        piece.count = piece_len_t'(prefix) + runs + piece_len_t'(run_ends && run_q != '1);
      end
      WrLiteral: begin
        piece.valid = 1'b1;
        piece.literal = 1'b1;
        piece.count   = (lit_left_q < count_t'(PieceBytes)) ? piece_len_t'(lit_left_q)
            : piece_len_t'(PieceBytes);
      end
      default: ;
    endcase
  end

  cbg_lz4_copy u_copy_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (load_valid),
      .wr_line(load_line),
      .wr_data(load_data),
      .rd_en  (state_q == WrLiteral),
      .rd_addr(lit_addr_q),
      .rd_data(w_rd_data)
  );

  // Sequence control. run_q holds the length still to write past the
  // nibble, or all ones when the field has no extra bytes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= WrIdle;
      overflow_q  <= 1'b0;
      issued_q    <= '0;
      cur_q       <= '0;
      run_q       <= '0;
      run_first_q <= 1'b0;
      lit_addr_q  <= '0;
      lit_left_q  <= '0;
      drain_q     <= '0;
    end else begin
      case (state_q)
        WrIdle: begin
          if (start) begin
            state_q    <= WrNext;
            overflow_q <= 1'b0;
            issued_q   <= '0;
          end
        end

        WrNext: begin
          if (fifo_valid) begin
            cur_q <= fifo_seq;
            lit_addr_q <= fifo_seq.lit_start;
            lit_left_q <= fifo_seq.lit_len;
            run_first_q <= 1'b1;
            run_q       <= (fifo_seq.lit_len < count_t'(LenNibble)) ? '1
                : fifo_seq.lit_len - count_t'(LenNibble);
            if ((issued_q + seq_size) > size_t'(MaxBytes)) begin
              overflow_q <= 1'b1;
              state_q    <= WrDone;
            end else begin
              issued_q <= issued_q + seq_size;
              state_q  <= WrHead;
            end
          end
        end

        WrHead, WrTrail: begin
          logic       trail_first;
          piece_len_t runs;
          trail_first = run_first_q && (state_q == WrTrail);
          runs = run_count(run_q, trail_first ? TrailCap : HeadCap);
          run_first_q <= 1'b0;
          if (run_q != '1 && runs == piece_len_t'(trail_first ? TrailCap : HeadCap)) begin
            run_q <= run_q - count_t'(runs) * count_t'(RunByte);
          end else if (state_q == WrHead) begin
            state_q <= (cur_q.lit_len != '0) ? WrLiteral : WrTrail;
            run_first_q <= 1'b1;
            run_q <= (cur_q.match_len - count_t'(MinMatch) < count_t'(LenNibble)) ? '1
                : cur_q.match_len - count_t'(MinMatch) - count_t'(LenNibble);
          end else begin
            state_q <= WrNext;
          end
        end

        WrLiteral: begin
          lit_addr_q <= lit_addr_q + pos_t'(PieceBytes);
          lit_left_q <= lit_left_q - count_t'(piece.count);
          if (lit_left_q <= count_t'(PieceBytes)) begin
            state_q <= cur_q.last ? WrFlush : WrTrail;
            drain_q <= '0;
          end
        end

        WrFlush: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == ($bits(drain_q))'(PipeStages)) state_q <= WrDone;
        end

        WrDone: state_q <= WrIdle;

        default: state_q <= WrIdle;
      endcase
    end
  end

  // Piece pipeline, as long as the copy's read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= int'(PipeStages); k++) pipe_q[k] <= '0;
    end else begin
      pipe_q[1] <= piece;
      for (int k = 2; k <= int'(PipeStages); k++) pipe_q[k] <= pipe_q[k-1];
    end
  end

  assign pack_valid = pipe_q[PipeStages].valid && (pipe_q[PipeStages].count != '0);
  assign pack_count = pipe_q[PipeStages].count;
  assign pack_bytes = pipe_q[PipeStages].literal ? w_rd_data : pipe_q[PipeStages].bytes;

  // Packer
  assign fill_sum   = {1'b0, fill_q} + (FillW + 1)'(pack_count);

  always_comb begin
    line_merged = line_q;
    line_spill  = '0;
    for (int j = 0; j < int'(LineBytes); j++) begin
      fill_t distance;
      distance = fill_t'(j) - fill_q;
      if (j >= int'(fill_q) && distance < fill_t'(pack_count)) begin
        line_merged[8*j+:8] = pack_bytes[8*distance[3:0]+:8];
      end
    end
    for (int j = 0; j < int'(PieceBytes); j++) begin
      logic [3:0] source;
      source = 4'(j) - fill_q[3:0];
      if (fill_q != '0 && (7'(j) + 7'(LineBytes) - 7'(fill_q)) < 7'(pack_count)) begin
        line_spill[8*j+:8] = pack_bytes[8*source+:8];
      end
    end
  end

  assign flush_write = (state_q == WrFlush) && (drain_q == ($bits(
      drain_q
  ))'(PipeStages)) && (fill_q != '0);
  assign line_write = (pack_valid && fill_sum >= (FillW + 1)'(LineBytes)) || flush_write;
  assign line_write_data = flush_write ? line_q : line_merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q       <= '0;
      line_index_q <= '0;
    end else if (state_q == WrIdle && start) begin
      fill_q       <= '0;
      line_index_q <= '0;
    end else begin
      if (pack_valid) fill_q <= fill_t'(fill_sum);
      if (line_write) line_index_q <= line_index_q + 1'b1;
      if (flush_write) fill_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WrIdle && start) begin
      line_q <= '0;
    end else if (pack_valid) begin
      line_q <= (fill_sum >= (FillW + 1)'(LineBytes)) ? line_spill : line_merged;
    end
  end

  cbg_ram_sp #(
      .Depth    (MaxLines),
      .Width    (cbg_pkg::LineW),
      .OutputReg(1'b1)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (line_write || wb_rd_en),
      .we     (line_write),
      .addr   (line_write ? line_index_q[OutLineW-1:0] : wb_rd_line),
      .wr_data(line_write_data),
      .rd_data(wb_rd_data)
  );

  assign done       = state_q == WrDone;
  assign overflow   = overflow_q;
  assign out_lines  = line_index_q;
  assign out_length = cbg_pkg::lz4_len_t'(issued_q);

  logic unused_fields;
  assign unused_fields = ^{fifo_count, cur_q.lit_start};

`ifndef SYNTHESIS
  // Output stays within 56 lines
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> line_index_q < (OutLineW + 1)'(MaxLines))
  else $error("output line past line 55");
  assert property (@(posedge clk) disable iff (!rst_n) issued_q <= size_t'(MaxBytes))
  else $error("output longer than the raw limit");

  // The packer wrote exactly the bytes that were sized
  assert property (@(posedge clk) disable iff (!rst_n) done && !overflow_q |->
      size_t'({line_index_q, 6'b0}) >= issued_q && size_t'({line_index_q, 6'b0}) < issued_q + size_t'(LineBytes))
  else $error("packed lines disagree with the sized length");

  // No read of the output RAM while it is written
  assert property (@(posedge clk) disable iff (!rst_n) !(line_write && wb_rd_en))
  else $error("write-back read during packing");
  assert property (@(posedge clk) disable iff (!rst_n) wb_rd_en |-> wb_rd_line < OutLineW'(MaxLines))
  else $error("write-back read past line 55");
`endif

endmodule
