// Greedy LZ4 match finder. A front pipeline looks up one position a cycle:
// it reads 16 bytes, hashes the first 4, reads and updates the hash table,
// reads 16 bytes at the candidate and counts the equal bytes, and queues the
// result. The scan stage takes results in order while the front runs ahead,
// so after a short match we drop the results inside it and keep the rest. A
// match of 16 bytes or more is extended 16 bytes a cycle, and the front
// restarts behind it.
module cbg_lz4_match
  import cbg_lz4_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               load_valid,
    input cbg_pkg::line_idx_t load_line,
    input cbg_pkg::line_t     load_data,

    input  logic start,
    input  logic cut,
    input  logic abort,
    output logic ready,
    output logic busy,

    output logic seq_valid,
    input  logic seq_ready,
    output seq_t seq
);

  localparam int unsigned Stages = 10;
  localparam int unsigned ResultDepth = 16;
  localparam int unsigned ResultIdxW = $clog2(ResultDepth);
  localparam int unsigned ExtStages = 3;
  localparam int unsigned LenW = 5;

  typedef logic [ResultIdxW-1:0] result_idx_t;
  typedef logic [LenW-1:0] len_t;

  typedef struct packed {
    logic valid;
    gen_t gen;
    pos_t pos;
  } entry_t;

  typedef enum logic [2:0] {
    FindClear,
    FindIdle,
    FindScan,
    FindExtend,
    FindExtEnd,
    FindFinal
  } find_state_e;

  find_state_e                   state_q;
  gen_t                          gen_q;
  hash_t                         clear_index_q;
  count_t                        anchor_q;

  // Front
  count_t                        front_pos_q;
  count_t                        miss_q;
  count_t                        contig_q;
  count_t                        step;
  logic                          issue;
  logic                          front_open;
  logic                          credit_ok;

  // Pipeline registers, index = cycles since issue
  logic        [       Stages:1] stage_valid_q;
  pos_t                          stage_pos_q        [   1:Stages];
  piece_t                        stage_cur_q        [   4:Stages];
  logic        [           31:0] hash_low_q;
  logic        [           15:0] hash_high_q;
  hash_t                         stage_hash_q       [        5:6];
  logic                          forward_q;
  pos_t                          forward_pos_q;
  logic                          forward_late_q;
  pos_t                          forward_late_pos_q;
  pos_t                          stage_cand_q       [   8:Stages];
  logic        [       Stages:8] stage_cand_ok_q;
  logic        [           31:0] hash_product;
  entry_t                        table_rd_data;
  entry_t                        table_entry;
  logic                          cand_ok;

  // Result queue
  pos_t                          result_pos_q       [ResultDepth];
  pos_t                          result_cand_q      [ResultDepth];
  len_t                          result_len_q       [ResultDepth];
  logic        [ResultDepth-1:0] result_hit_q;
  count_t                        result_end_q       [ResultDepth];
  logic        [ResultDepth-1:0] result_long_q;
  result_idx_t                   result_head_q;
  logic        [   ResultIdxW:0] result_count_q;
  logic        [ResultDepth-1:0] result_occupied;
  logic        [ResultDepth-1:0] result_below;
  logic        [   ResultIdxW:0] result_drop;
  logic                          push_result;
  len_t                          compare_len;
  len_t                          push_len;
  len_t                          stage_room_q;
  logic                          stage_long_ok_q;
  logic                          head_long;
  logic        [   ResultIdxW:0] inflight;

  // Scan
  logic                          have_head;
  pos_t                          head_pos;
  pos_t                          head_cand;
  len_t                          head_len;
  logic                          head_hit;
  logic                          long_hit;
  logic                          short_hit;
  logic                          pop_miss;
  count_t                        short_len;
  count_t                        match_end;
  logic                          keep_front;
  logic                          kill_below;
  logic                          kill_all;
  count_t                        kill_pos;
  logic                          pipe_empty;
  logic                          front_done;

  // Extension
  pos_t                          ext_pos_q;
  pos_t                          ext_cand_q;
  count_t                        ext_issue_q;
  count_t                        ext_confirmed_q;
  count_t                        ext_end_q;
  logic                          ext_issue;
  logic        [    ExtStages:1] ext_valid_q;
  count_t                        ext_offset_q       [1:ExtStages];
  len_t                          ext_len;
  count_t                        ext_room;
  len_t                          ext_limit;
  logic                          ext_stop;

  // Copies
  logic                          a_rd_en;
  pos_t                          a_rd_addr;
  piece_t                        a_rd_data;
  logic                          b_rd_en;
  pos_t                          b_rd_addr;
  piece_t                        b_rd_data;

  // Leading equal bytes of two pieces
  function automatic len_t equal_bytes(input piece_t left, input piece_t right);
    len_t result;
    logic run;
    result = '0;
    run    = 1'b1;
    for (int i = 0; i < int'(PieceBytes); i++) begin
      run = run && (left[8*i+:8] == right[8*i+:8]);
      if (run) result = len_t'(i + 1);
    end
    return result;
  endfunction

  function automatic count_t min_count(input count_t left, input count_t right);
    return (left < right) ? left : right;
  endfunction

  // Chunk copies: A for the front and the current side of an extension, B
  // for candidates
  cbg_lz4_copy u_copy_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (load_valid),
      .wr_line(load_line),
      .wr_data(load_data),
      .rd_en  (a_rd_en),
      .rd_addr(a_rd_addr),
      .rd_data(a_rd_data)
  );

  cbg_lz4_copy u_copy_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (load_valid),
      .wr_line(load_line),
      .wr_data(load_data),
      .rd_en  (b_rd_en),
      .rd_addr(b_rd_addr),
      .rd_data(b_rd_data)
  );

  assign a_rd_en = issue || ext_issue;
  assign a_rd_addr = ext_issue ? pos_t'(ext_pos_q + ext_issue_q) : pos_t'(front_pos_q);
  assign b_rd_en = (stage_valid_q[7] && cand_ok) || ext_issue;
  assign b_rd_addr = ext_issue ? pos_t'(ext_cand_q + ext_issue_q) : table_entry.pos;

  // Front issue
  assign step = count_t'(1) + (miss_q >> SkipTrigger);
  assign inflight = (ResultIdxW + 1)'($countones(stage_valid_q)) + result_count_q;
  assign credit_ok = inflight < (ResultIdxW + 1)'(ResultDepth);
  assign front_open = (state_q == FindScan) && !cut && !abort && credit_ok
      && (front_pos_q <= count_t'(LastMatchStart));
  assign issue = front_open && !long_hit && !(short_hit && !keep_front);
  assign front_done = front_pos_q > count_t'(LastMatchStart);

  // Hash of the first four bytes, split over two stages
  assign hash_product = hash_low_q + {hash_high_q, 16'h0000};

  // Hash table, written one stage after the read. A read that meets the
  // write of the same entry takes the written position instead, because the
  // RAM returns undefined data then.
  cbg_ram_1r1w #(
      .Depth    (HashEntries),
      .Width    ($bits(entry_t)),
      .OutputReg(1'b1)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  ((state_q == FindClear) || stage_valid_q[6]),
      .wr_addr((state_q == FindClear) ? clear_index_q : stage_hash_q[6]),
      .wr_data((state_q == FindClear) ? entry_t'('0) : entry_t'({1'b1, gen_q, stage_pos_q[6]})),
      .rd_en  (stage_valid_q[5]),
      .rd_addr(stage_hash_q[5]),
      .rd_data(table_rd_data)
  );

  always_comb begin
    table_entry = table_rd_data;
    if (forward_late_q) table_entry = '{valid: 1'b1, gen: gen_q, pos: forward_late_pos_q};
  end

  assign cand_ok = table_entry.valid && (table_entry.gen == gen_q)
      && (table_entry.pos < stage_pos_q[7]);

  // Pipeline. The room left before the end rule's limit is found a stage
  // early, so the queue stores clamped lengths and match ends.
  assign compare_len = equal_bytes(stage_cur_q[Stages], b_rd_data);
  assign push_len = (compare_len < stage_room_q) ? compare_len : stage_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      for (int k = 1; k <= int'(Stages); k++) begin
        logic valid_in;
        pos_t pos_in;
        valid_in = (k == 1) ? issue : stage_valid_q[k-1];
        pos_in   = (k == 1) ? pos_t'(front_pos_q) : stage_pos_q[k-1];
        stage_valid_q[k] <= valid_in && !kill_all && !(kill_below && (count_t'(pos_in) < kill_pos));
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_pos_q[1] <= pos_t'(front_pos_q);
    for (int k = 2; k <= int'(Stages); k++) stage_pos_q[k] <= stage_pos_q[k-1];
    stage_cur_q[4] <= a_rd_data;
    for (int k = 5; k <= int'(Stages); k++) stage_cur_q[k] <= stage_cur_q[k-1];
    hash_low_q <= a_rd_data[31:0] * HashPrime[15:0];
    hash_high_q <= a_rd_data[15:0] * HashPrime[31:16];
    stage_hash_q[5] <= hash_product[31-:HashBits];
    stage_hash_q[6] <= stage_hash_q[5];
    forward_q <= stage_valid_q[6] && (stage_hash_q[6] == stage_hash_q[5]);
    forward_pos_q <= stage_pos_q[6];
    forward_late_q <= forward_q;
    forward_late_pos_q <= forward_pos_q;
    stage_room_q <= (count_t'(MatchLimit) - count_t'(stage_pos_q[Stages-1]) < count_t'(PieceBytes))
        ? len_t'(count_t'(MatchLimit) - count_t'(stage_pos_q[Stages-1])) : len_t'(PieceBytes);
    stage_long_ok_q <= (count_t'(stage_pos_q[Stages-1]) + count_t'(PieceBytes)) < count_t'(MatchLimit);
    stage_cand_q[8] <= table_entry.pos;
    stage_cand_ok_q[8] <= cand_ok;
    for (int k = 9; k <= int'(Stages); k++) begin
      stage_cand_q[k]    <= stage_cand_q[k-1];
      stage_cand_ok_q[k] <= stage_cand_ok_q[k-1];
    end
  end

  // Result queue. Results sit in position order, so a kill below a position
  // removes a run from the head.
  always_comb begin
    for (int i = 0; i < int'(ResultDepth); i++) begin
      result_idx_t distance;
      distance = result_idx_t'(i) - result_head_q;
      result_occupied[i] = (ResultIdxW + 1)'(distance) < result_count_q;
      result_below[i] = result_occupied[i] && (count_t'(result_pos_q[i]) < kill_pos);
    end
  end

  always_comb begin
    result_drop = '0;
    if (kill_all) result_drop = result_count_q;
    else if (kill_below) result_drop = (ResultIdxW + 1)'($countones(result_below));
    else if (pop_miss) result_drop = (ResultIdxW + 1)'(1);
  end

  assign push_result = stage_valid_q[Stages] && !kill_all
      && !(kill_below && (count_t'(stage_pos_q[Stages]) < kill_pos));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_head_q  <= '0;
      result_count_q <= '0;
    end else if (state_q == FindIdle) begin
      result_head_q  <= '0;
      result_count_q <= '0;
    end else begin
      result_head_q  <= result_head_q + result_idx_t'(result_drop);
      result_count_q <= result_count_q - result_drop + (ResultIdxW + 1)'(push_result);
    end
  end

  always_ff @(posedge clk) begin
    if (push_result) begin
      result_idx_t tail;
      tail = result_head_q + result_idx_t'(result_count_q);
      result_pos_q[tail]  <= stage_pos_q[Stages];
      result_cand_q[tail] <= stage_cand_q[Stages];
      result_len_q[tail]  <= push_len;
      result_end_q[tail]  <= count_t'(stage_pos_q[Stages]) + count_t'(push_len);
      result_long_q[tail] <= (compare_len == len_t'(PieceBytes)) && stage_long_ok_q;
      result_hit_q[tail]  <= stage_cand_ok_q[Stages] && (compare_len >= len_t'(MinMatch));
    end
  end

  // Scan decisions
  assign have_head = result_count_q != '0;
  assign head_pos = result_pos_q[result_head_q];
  assign head_cand = result_cand_q[result_head_q];
  assign head_len = result_len_q[result_head_q];
  assign head_hit = result_hit_q[result_head_q];
  assign head_long = result_long_q[result_head_q];

  assign short_len = count_t'(head_len);
  assign long_hit = (state_q == FindScan) && !cut && !abort && have_head && head_hit && head_long;
  assign short_hit = (state_q == FindScan) && !cut && !abort && have_head && head_hit
      && !long_hit && seq_ready;
  assign pop_miss = (state_q == FindScan) && !cut && !abort && have_head && !head_hit;
  assign match_end = result_end_q[result_head_q];

  // The queued positions past a short match are kept when they run on from
  // its end without a gap, which holds once the step is back to one
  assign keep_front = (contig_q <= match_end) && (match_end <= front_pos_q);

  assign pipe_empty = (stage_valid_q == '0) && !have_head;

  always_comb begin
    kill_all   = 1'b0;
    kill_below = 1'b0;
    kill_pos   = match_end;
    if (state_q == FindScan) begin
      if (cut || abort || long_hit) kill_all = 1'b1;
      else if (short_hit) begin
        if (keep_front) kill_below = 1'b1;
        else kill_all = 1'b1;
      end
    end else if (state_q != FindIdle && state_q != FindClear) begin
      kill_all = 1'b1;
    end
  end

  // Extension pieces
  assign ext_room = count_t'(MatchLimit) - count_t'(ext_pos_q) - ext_offset_q[ExtStages];
  assign ext_limit = (ext_room < count_t'(PieceBytes)) ? len_t'(ext_room) : len_t'(PieceBytes);
  assign ext_len = equal_bytes(a_rd_data, b_rd_data);
  assign ext_stop = ext_valid_q[ExtStages] && ((ext_len < ext_limit) || (ext_room <= count_t'(PieceBytes)));
  // A piece issued in the stopping cycle is dropped in the next
  assign ext_issue = (state_q == FindExtend) && !cut && !abort
      && ((count_t'(ext_pos_q) + ext_issue_q) < count_t'(MatchLimit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid_q <= '0;
    end else begin
      ext_valid_q[1] <= ext_issue;
      for (int k = 2; k <= int'(ExtStages); k++) begin
        ext_valid_q[k] <= ext_valid_q[k-1] && !ext_stop && (state_q == FindExtend);
      end
    end
  end

  always_ff @(posedge clk) begin
    ext_offset_q[1] <= ext_issue_q;
    for (int k = 2; k <= int'(ExtStages); k++) ext_offset_q[k] <= ext_offset_q[k-1];
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= FindClear;
      gen_q           <= '0;
      clear_index_q   <= '0;
      anchor_q        <= '0;
      front_pos_q     <= '0;
      miss_q          <= '0;
      contig_q        <= '0;
      ext_pos_q       <= '0;
      ext_cand_q      <= '0;
      ext_issue_q     <= '0;
      ext_confirmed_q <= '0;
      ext_end_q       <= '0;
    end else begin
      // Front position
      if (issue) begin
        if (short_hit) begin
          front_pos_q <= front_pos_q + 1'b1;
          miss_q      <= front_pos_q - match_end + 1'b1;
        end else begin
          front_pos_q <= front_pos_q + step;
          miss_q      <= miss_q + 1'b1;
          if (step != count_t'(1)) contig_q <= front_pos_q + step;
        end
      end else if (short_hit) begin
        if (keep_front) begin
          miss_q <= front_pos_q - match_end;
        end else begin
          front_pos_q <= match_end;
          miss_q      <= '0;
          contig_q    <= match_end;
        end
      end

      case (state_q)
        FindClear: begin
          clear_index_q <= clear_index_q + 1'b1;
          if (clear_index_q == hash_t'(HashEntries - 1)) begin
            state_q <= FindIdle;
            gen_q   <= gen_t'(1);
          end
        end

        FindIdle: begin
          if (start) begin
            state_q     <= FindScan;
            anchor_q    <= '0;
            front_pos_q <= '0;
            miss_q      <= '0;
            contig_q    <= '0;
          end
        end

        FindScan: begin
          if (abort) begin
            state_q <= FindIdle;
            gen_q   <= gen_q + 1'b1;
            if (gen_q == '1) state_q <= FindClear;
          end else if (cut) begin
            state_q <= FindFinal;
          end else if (long_hit) begin
            state_q         <= FindExtend;
            ext_pos_q       <= head_pos;
            ext_cand_q      <= head_cand;
            ext_issue_q     <= count_t'(PieceBytes);
            ext_confirmed_q <= count_t'(PieceBytes);
          end else if (short_hit) begin
            anchor_q <= match_end;
          end else if (pipe_empty && front_done) begin
            state_q <= FindFinal;
          end
        end

        FindExtend: begin
          if (ext_issue) ext_issue_q <= ext_issue_q + count_t'(PieceBytes);
          if (ext_valid_q[ExtStages] && !ext_stop) begin
            ext_confirmed_q <= ext_offset_q[ExtStages] + count_t'(PieceBytes);
          end
          if (abort) begin
            state_q <= FindIdle;
            gen_q   <= gen_q + 1'b1;
            if (gen_q == '1) state_q <= FindClear;
          end else if (ext_stop) begin
            state_q <= FindExtEnd;
            ext_end_q <= count_t'(ext_pos_q) + ext_offset_q[ExtStages] + min_count(
                count_t'(ext_len), count_t'(ext_limit)
            );
          end else if (cut) begin
            state_q   <= FindExtEnd;
            ext_end_q <= count_t'(ext_pos_q) + ext_confirmed_q;
          end
        end

        FindExtEnd: begin
          if (abort) begin
            state_q <= FindIdle;
            gen_q   <= gen_q + 1'b1;
            if (gen_q == '1) state_q <= FindClear;
          end else if (seq_ready) begin
            state_q     <= cut ? FindFinal : FindScan;
            anchor_q    <= ext_end_q;
            front_pos_q <= ext_end_q;
            miss_q      <= '0;
            contig_q    <= ext_end_q;
          end
        end

        FindFinal: begin
          if (abort || seq_ready) begin
            state_q <= FindIdle;
            gen_q   <= gen_q + 1'b1;
            if (gen_q == '1) state_q <= FindClear;
          end
        end

        default: state_q <= FindIdle;
      endcase
    end
  end

  // Sequences
  always_comb begin
    seq_valid = 1'b0;
    seq       = '0;
    case (state_q)
      FindScan: begin
        seq_valid     = short_hit;
        seq.lit_start = pos_t'(anchor_q);
        seq.lit_len   = count_t'(head_pos) - anchor_q;
        seq.offset    = head_pos - head_cand;
        seq.match_len = short_len;
      end
      FindExtEnd: begin
        seq_valid     = !abort;
        seq.lit_start = pos_t'(anchor_q);
        seq.lit_len   = count_t'(ext_pos_q) - anchor_q;
        seq.offset    = ext_pos_q - ext_cand_q;
        seq.match_len = ext_end_q - count_t'(ext_pos_q);
      end
      FindFinal: begin
        seq_valid     = !abort;
        seq.last      = 1'b1;
        seq.lit_start = pos_t'(anchor_q);
        seq.lit_len   = count_t'(ChunkBytes) - anchor_q;
      end
      default: ;
    endcase
  end

  assign ready = state_q == FindIdle;
  assign busy  = (state_q != FindIdle) && (state_q != FindClear);

  logic unused_product;
  assign unused_product = ^hash_product[31-HashBits:0];

`ifndef SYNTHESIS
  // Sequence handshake holds
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid && !seq_ready && !abort |=> seq_valid
      && $stable(
      seq
  ))
  else $error("sequence changed before it was taken");

  // Every match keeps the block format's end rules
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid && !seq.last |->
      seq.match_len >= count_t'(MinMatch)
      && (count_t'(seq.lit_start) + seq.lit_len) <= count_t'(LastMatchStart)
      && (count_t'(seq.lit_start) + seq.lit_len + seq.match_len) <= count_t'(MatchLimit)
      && seq.offset != '0 && count_t'(seq.offset) <= count_t'(seq.lit_start) + seq.lit_len)
  else
    $error(
        "sequence breaks the end rules: start %0d literals %0d match %0d offset %0d state %0d",
        seq.lit_start,
        seq.lit_len,
        seq.match_len,
        seq.offset,
        state_q
    );
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid && seq.last |->
      seq.lit_len >= count_t'(LastLiterals) && count_t'(seq.lit_start) + seq.lit_len == count_t'(ChunkBytes))
  else $error("last sequence does not end the chunk");

  // Queue bounds and result order
  assert property (@(posedge clk) disable iff (!rst_n) result_count_q <= (ResultIdxW + 1)'(ResultDepth))
  else $error("result queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) push_result |-> result_count_q - result_drop
      < (ResultIdxW + 1)'(ResultDepth))
  else $error("result pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) short_hit || long_hit |-> head_hit
      && head_cand < head_pos && count_t'(head_pos) >= anchor_q)
  else $error("match behind the anchor or from the future");

  // Ports never shared
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && ext_issue))
  else $error("front and extension read the same copy");
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_valid_q[7] && cand_ok && ext_issue))
  else $error("candidate read during an extension");
`endif

endmodule
