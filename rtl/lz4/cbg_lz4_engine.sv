// One LZ4 engine. It loads the task's chunk into its own copies, runs the
// match finder and the sequence writer side by side, and writes a result
// that fits back over the start of the task's buffer. The cycle of the last
// loaded line plus FixedCycles gives the answer time of a fixed-time task.
module cbg_lz4_engine
  import cbg_lz4_pkg::*;
#(
    parameter int unsigned TagWidth = cbg_pkg::TagW,
    parameter int unsigned BufWidth = cbg_pkg::BufW
) (
    input logic clk,
    input logic rst_n,

    input time_t now,

    // Jobs
    output logic                job_want,
    input  logic                job_load,
    input  logic [TagWidth-1:0] job_tag,
    input  logic [BufWidth-1:0] job_buf,
    input  logic                job_fixed,

    // Line reads
    output logic                              rd_req,
    input  logic                              rd_grant,
    output logic               [BufWidth-1:0] rd_buf,
    output cbg_pkg::line_idx_t                rd_line,
    input  logic                              fill_valid,
    input  cbg_pkg::line_t                    fill_data,

    // Line writes
    output logic                              wr_req,
    input  logic                              wr_grant,
    output logic               [BufWidth-1:0] wr_buf,
    output cbg_pkg::line_idx_t                wr_line,
    output cbg_pkg::line_t                    wr_data,

    // Results
    output logic                             result_valid,
    input  logic                             result_take,
    output logic              [TagWidth-1:0] result_tag,
    output logic                             result_raw,
    output cbg_pkg::lz4_len_t                result_length,
    output logic                             result_fixed,
    output time_t                            result_deadline,

    output logic busy
);

  localparam int unsigned LoadCountW = cbg_pkg::LineIdxW + 1;
  localparam int unsigned WbDepth = 4;
  localparam int unsigned WbCountW = $clog2(WbDepth + 1);
  localparam int unsigned WbLatency = 2;

  typedef enum logic [2:0] {
    EngIdle,
    EngLoad,
    EngMatch,
    EngWriteback,
    EngResult
  } engine_state_e;

  engine_state_e                      state_q;
  logic              [  TagWidth-1:0] tag_q;
  logic              [  BufWidth-1:0] buf_q;
  logic                               fixed_q;
  time_t                              deadline_q;
  logic              [LoadCountW-1:0] rd_next_q;
  logic              [LoadCountW-1:0] fill_count_q;
  logic                               start_q;
  count_t                             budget_q;
  logic                               cut;
  logic                               raw_q;
  cbg_pkg::lz4_len_t                  length_q;
  logic              [    OutLineW:0] lines_q;

  logic                               finder_ready;
  logic                               finder_busy;
  logic                               finder_abort;
  logic                               seq_valid;
  logic                               seq_ready;
  seq_t                               seq;
  logic                               writer_done;
  logic                               writer_overflow;
  logic              [    OutLineW:0] writer_lines;
  cbg_pkg::lz4_len_t                  writer_length;

  logic                               wb_rd_en;
  logic              [    OutLineW:0] wb_issued_q;
  logic              [    OutLineW:0] wb_sent_q;
  logic              [   WbLatency:1] wb_pending_q;
  cbg_pkg::line_t                     wb_rd_data;
  logic                               wb_fifo_ready;
  logic                               wb_fifo_valid;
  logic              [  WbCountW-1:0] wb_fifo_count;
  logic              [  WbCountW-1:0] wb_outstanding;

  // Load
  assign job_want = (state_q == EngIdle) && finder_ready;
  assign rd_req   = (state_q == EngLoad) && (rd_next_q < LoadCountW'(ChunkLines));
  assign rd_buf   = buf_q;
  assign rd_line  = cbg_pkg::line_idx_t'(rd_next_q);

  // Matching and writing
  cbg_lz4_match u_match (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(fill_valid),
      .load_line (cbg_pkg::line_idx_t'(fill_count_q)),
      .load_data (fill_data),
      .start     (start_q),
      .cut       (cut),
      .abort     (finder_abort),
      .ready     (finder_ready),
      .busy      (finder_busy),
      .seq_valid (seq_valid),
      .seq_ready (seq_ready),
      .seq       (seq)
  );

  cbg_lz4_writer u_writer (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(fill_valid),
      .load_line (cbg_pkg::line_idx_t'(fill_count_q)),
      .load_data (fill_data),
      .start     (start_q),
      .seq_valid (seq_valid),
      .seq_ready (seq_ready),
      .seq       (seq),
      .done      (writer_done),
      .overflow  (writer_overflow),
      .out_lines (writer_lines),
      .out_length(writer_length),
      .wb_rd_en  (wb_rd_en),
      .wb_rd_line(wb_issued_q[OutLineW-1:0]),
      .wb_rd_data(wb_rd_data)
  );

  // A raw result stops the finder at once
  assign finder_abort = writer_done && writer_overflow && finder_busy;
  assign cut = budget_q == count_t'(MatchBudget);

  // Write-back through a short queue that covers the RAM latency
  assign wb_outstanding = wb_fifo_count + WbCountW'($countones(wb_pending_q));
  assign wb_rd_en = (state_q == EngWriteback) && (wb_issued_q < lines_q)
      && (wb_outstanding < WbCountW'(WbDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_pending_q <= '0;
    else wb_pending_q <= {wb_pending_q[WbLatency-1:1], wb_rd_en};
  end

  cbg_fifo #(
      .payload_t(cbg_pkg::line_t),
      .Depth    (WbDepth)
  ) u_wb_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_pending_q[WbLatency]),
      .in_ready (wb_fifo_ready),
      .in_data  (wb_rd_data),
      .out_valid(wb_fifo_valid),
      .out_ready(wr_grant),
      .out_data (wr_data),
      .count    (wb_fifo_count)
  );

  assign wr_req  = wb_fifo_valid;
  assign wr_buf  = buf_q;
  assign wr_line = cbg_pkg::line_idx_t'(wb_sent_q);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= EngIdle;
      tag_q        <= '0;
      buf_q        <= '0;
      fixed_q      <= 1'b0;
      deadline_q   <= '0;
      rd_next_q    <= '0;
      fill_count_q <= '0;
      start_q      <= 1'b0;
      budget_q     <= '0;
      raw_q        <= 1'b0;
      length_q     <= '0;
      lines_q      <= '0;
      wb_issued_q  <= '0;
      wb_sent_q    <= '0;
    end else begin
      start_q <= 1'b0;
      case (state_q)
        EngIdle: begin
          if (job_load) begin
            state_q      <= EngLoad;
            tag_q        <= job_tag;
            buf_q        <= job_buf;
            fixed_q      <= job_fixed;
            rd_next_q    <= '0;
            fill_count_q <= '0;
          end
        end

        EngLoad: begin
          if (rd_grant) rd_next_q <= rd_next_q + 1'b1;
          if (fill_valid) begin
            fill_count_q <= fill_count_q + 1'b1;
            if (fill_count_q == LoadCountW'(ChunkLines - 1)) begin
              state_q    <= EngMatch;
              start_q    <= 1'b1;
              budget_q   <= '0;
              deadline_q <= now + time_t'(FixedCycles);
            end
          end
        end

        EngMatch: begin
          if (!cut) budget_q <= budget_q + 1'b1;
          if (writer_done) begin
            raw_q       <= writer_overflow;
            length_q    <= writer_overflow ? '0 : writer_length;
            lines_q     <= writer_lines;
            wb_issued_q <= '0;
            wb_sent_q   <= '0;
            state_q     <= writer_overflow ? EngResult : EngWriteback;
          end
        end

        EngWriteback: begin
          if (wb_rd_en) wb_issued_q <= wb_issued_q + 1'b1;
          if (wr_grant) wb_sent_q <= wb_sent_q + 1'b1;
          if (wr_grant && (wb_sent_q + 1'b1 == lines_q)) state_q <= EngResult;
        end

        EngResult: begin
          if (result_take) state_q <= EngIdle;
        end

        default: state_q <= EngIdle;
      endcase
    end
  end

  assign result_valid    = state_q == EngResult;
  assign result_tag      = tag_q;
  assign result_raw      = raw_q;
  assign result_length   = length_q;
  assign result_fixed    = fixed_q;
  assign result_deadline = deadline_q;
  assign busy            = state_q != EngIdle;

`ifndef SYNTHESIS
  // Load and write-back bounds
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> state_q == EngLoad)
  else $error("line arrived outside the load");
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_req)
  else $error("read granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> wb_sent_q < lines_q
      && lines_q <= (OutLineW + 1)'(MaxLines))
  else $error("write past the result's last line");
  assert property (@(posedge clk) disable iff (!rst_n) wb_pending_q[WbLatency] |-> wb_fifo_ready)
  else $error("write-back queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_req)
  else $error("write granted without a request");

  // A result is exact and within the limit
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !result_raw |->
      result_length != '0 && result_length <= cbg_pkg::lz4_len_t'(MaxBytes))
  else $error("compressed length out of range");

  // Fixed-time work ends before its answer is due. The answer time holds
  // only while every write-back line takes at most WriteWait cycles at the
  // write port, its grant included, so a task stops being checked once one
  // of its lines has waited longer.
  localparam int unsigned LineWaitW = $clog2(WriteWait + 1);

  logic  [LineWaitW-1:0] line_wait_q;
  logic                  line_over;
  logic                  wait_over_q;
  time_t                 deadline_left;

  assign line_over = wr_req && !wr_grant && 32'(line_wait_q) >= WriteWait - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wait_q <= '0;
      wait_over_q <= 1'b0;
    end else begin
      if (!wr_req || wr_grant) line_wait_q <= '0;
      else if (!line_over) line_wait_q <= line_wait_q + 1'b1;
      if (job_load) wait_over_q <= 1'b0;
      else if (line_over) wait_over_q <= 1'b1;
    end
  end

  assign deadline_left = deadline_q - now;
  assert property (@(posedge clk) disable iff (!rst_n) busy && fixed_q && state_q != EngLoad
      && state_q != EngResult && !wait_over_q |->
      !deadline_left[TimeW-1] && deadline_left > time_t'(2))
  else $error("engine still busy at its fixed answer time");
`endif

endmodule
