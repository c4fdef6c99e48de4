// One SHA-256 engine. A chunk starts from its domain's salted midstate and is
// compressed as 64 data blocks, one per chunk-buffer line, and a constant
// length block, each in 64 rounds and one feed-forward cycle. The engine holds
// the next job and fetches one line ahead, so the next chunk's first block is
// loaded in the feed-forward cycle of the last block and 4,225 cycles separate
// back-to-back digests.
module cbg_sha_engine
  import cbg_sha_pkg::*;
#(
    parameter int unsigned TagWidth = cbg_pkg::TagW,
    parameter int unsigned BufWidth = cbg_pkg::BufW,
    // Ask for the next job once the current chunk reaches this block
    parameter int unsigned JobLeadBlock = DataBlocks - 2
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    output logic                  job_want,
    input  logic                  job_load,
    input  logic   [TagWidth-1:0] job_tag,
    input  logic   [BufWidth-1:0] job_buf,
    input  state_t                job_midstate,

    // Line reads
    output logic                              rd_req,
    input  logic                              rd_grant,
    output logic               [BufWidth-1:0] rd_buf,
    output cbg_pkg::line_idx_t                rd_line,
    input  logic                              fill_valid,
    input  cbg_pkg::line_t                    fill_data,

    // Digests
    output logic                  result_valid,
    input  logic                  result_take,
    output logic   [TagWidth-1:0] result_tag,
    output state_t                result_digest,

    output logic busy
);

  localparam cbg_pkg::line_idx_t LastLine = cbg_pkg::line_idx_t'(DataBlocks - 1);
  localparam block_t LastDataBlock = block_t'(DataBlocks - 1);
  localparam round_t LastRound = round_t'(Rounds - 1);

  typedef enum logic [1:0] {
    EngIdle,
    EngRound,
    EngFeed
  } engine_state_e;

  engine_state_e                     state_q;
  round_t                            round_q;
  block_t                            block_q;
  logic               [TagWidth-1:0] current_tag_q;

  logic                              next_valid_q;
  logic                              next_fetched_q;
  logic               [TagWidth-1:0] next_tag_q;
  logic               [BufWidth-1:0] next_buf_q;
  state_t                            next_midstate_q;

  logic                              fetch_busy_q;
  logic               [BufWidth-1:0] fetch_buf_q;
  cbg_pkg::line_idx_t                fetch_line_q;
  logic                              rd_pending_q;
  logic                              stage_valid_q;
  cbg_pkg::line_t                    stage_q;

  state_t                            work_q;
  state_t                            chain_q;
  window_t                           window_q;
  word_t                             hkw_q;

  logic                              result_valid_q;
  logic               [TagWidth-1:0] result_tag_q;
  state_t                            result_digest_q;

  state_t                            round_state;
  word_t                             round_hkw;
  window_t                           round_window;
  state_t                            feed_sum;
  logic                              step;
  logic                              start_ready;
  logic                              load_chunk;
  logic                              load_block;
  logic                              load_length;
  logic                              finish;
  logic                              consume_stage;
  state_t                            load_state;
  window_t                           load_window;
  word_t                             load_hkw;
  logic                              active;

  // Round datapath
  cbg_sha_round u_round (
      .state        (work_q),
      .hkw          (hkw_q),
      .window       (window_q),
      .next_constant(RoundConstants[round_q+1'b1]),
      .state_next   (round_state),
      .hkw_next     (round_hkw),
      .window_next  (round_window)
  );

  assign feed_sum = add_state(chain_q, work_q);

  // Sequencing. The stage holds the next job's first line whenever the
  // engine is idle or in the length block, because every line of the
  // current chunk has been consumed by then.
  assign step = state_q == EngRound;
  assign start_ready = next_valid_q && stage_valid_q;
  assign finish = (state_q == EngFeed) && (block_q == block_t'(LengthBlock)) && !result_valid_q;
  assign load_chunk = ((state_q == EngIdle) || finish) && start_ready;
  assign load_length = (state_q == EngFeed) && (block_q == LastDataBlock);
  assign load_block = load_length ||
      ((state_q == EngFeed) && (block_q < LastDataBlock) && stage_valid_q);
  assign consume_stage = load_chunk || (load_block && !load_length);

  // Block load: working variables, window and the first h + K + W
  always_comb begin
    word_t base_high;
    word_t base_low;
    load_state  = load_chunk ? next_midstate_q : feed_sum;
    load_window = load_length ? length_window() : line_to_window(stage_q);
    base_high   = load_chunk ? next_midstate_q.h : chain_q.h;
    base_low    = load_chunk ? '0 : work_q.h;
    load_hkw    = add4(base_high, base_low, RoundConstants[0], load_window[0]);
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EngIdle;
      round_q <= '0;
      block_q <= '0;
    end else if (load_chunk || load_block) begin
      state_q <= EngRound;
      round_q <= '0;
      block_q <= load_chunk ? '0 : block_q + 1'b1;
    end else if (finish) begin
      state_q <= EngIdle;
    end else if (step) begin
      round_q <= round_q + 1'b1;
      if (round_q == LastRound) state_q <= EngFeed;
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (load_chunk || load_block) begin
      work_q   <= load_state;
      chain_q  <= load_state;
      window_q <= load_window;
      hkw_q    <= load_hkw;
    end else if (step) begin
      work_q   <= round_state;
      window_q <= round_window;
      hkw_q    <= round_hkw;
    end
    if (load_chunk) current_tag_q <= next_tag_q;
  end

  // Next job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q   <= 1'b0;
      next_fetched_q <= 1'b0;
    end else if (job_load) begin
      next_valid_q   <= 1'b1;
      next_fetched_q <= 1'b0;
    end else begin
      if (load_chunk) next_valid_q <= 1'b0;
      if (!fetch_busy_q && next_valid_q) next_fetched_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      next_tag_q      <= job_tag;
      next_buf_q      <= job_buf;
      next_midstate_q <= job_midstate;
    end
  end

  assign job_want = !next_valid_q && ((state_q == EngIdle) || (block_q >= block_t'(JobLeadBlock)));

  // Line fetch. The next line is requested as soon as the stage empties at
  // the start of a block, so a read that returns within about 60 cycles
  // never stalls the engine.
  assign rd_req   = fetch_busy_q && !stage_valid_q && !rd_pending_q;
  assign rd_buf   = fetch_buf_q;
  assign rd_line  = fetch_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q  <= 1'b0;
      fetch_buf_q   <= '0;
      fetch_line_q  <= '0;
      rd_pending_q  <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      if (rd_grant) begin
        fetch_line_q <= fetch_line_q + 1'b1;
        if (fetch_line_q == LastLine) fetch_busy_q <= 1'b0;
      end else if (!fetch_busy_q && next_valid_q && !next_fetched_q) begin
        fetch_busy_q <= 1'b1;
        fetch_buf_q  <= next_buf_q;
        fetch_line_q <= '0;
      end

      if (rd_grant) rd_pending_q <= 1'b1;
      else if (fill_valid) rd_pending_q <= 1'b0;

      if (fill_valid) stage_valid_q <= 1'b1;
      else if (consume_stage) stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) stage_q <= fill_data;
  end

  // Digest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_valid_q <= 1'b0;
    else if (finish) result_valid_q <= 1'b1;
    else if (result_take) result_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      result_tag_q    <= current_tag_q;
      result_digest_q <= feed_sum;
    end
  end

  assign result_valid = result_valid_q;
  assign result_tag = result_tag_q;
  assign result_digest = result_digest_q;
  assign active = state_q != EngIdle;
  assign busy = active || next_valid_q || result_valid_q;

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) job_load |-> job_want)
  else $error("job loaded without a free slot");
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_req)
  else $error("read granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> rd_pending_q)
  else $error("line arrived without a read");
  assert property (@(posedge clk) disable iff (!rst_n) result_take |-> result_valid_q)
  else $error("digest taken while empty");
  assert property (@(posedge clk) disable iff (!rst_n) rd_req && !rd_grant |=> rd_req)
  else $error("read request withdrawn");

  // A chunk starts on its own first line
  assert property (@(posedge clk) disable iff (!rst_n)
      load_chunk |-> next_fetched_q && fetch_busy_q && fetch_buf_q == next_buf_q
          && fetch_line_q == cbg_pkg::line_idx_t'(1))
  else $error("chunk started without its first line");

  // Stage and read never overlap
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_valid_q && rd_pending_q))
  else $error("read outstanding with a full stage");
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q |-> !fill_valid)
  else $error("line overwrote the stage");
`endif

endmodule
