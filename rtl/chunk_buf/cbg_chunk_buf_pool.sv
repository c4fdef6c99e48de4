// Chunk buffer allocation, per-namespace accounting and reader counts.
// Free buffer ids sit in a FIFO that is filled with every id but the admin
// buffer after reset. A namespace allocates inside its floor first and then
// from the shared pool, and a buffer goes back to the FIFO when its reader
// count drops to zero.
module cbg_chunk_buf_pool
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t,
    localparam int unsigned PoolBufs = Cfg.NumBufs - 1,
    localparam int unsigned FreeCountWidth = $clog2(Cfg.NumBufs + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [BufW:0] shared_bufs,
    input logic [BufW:0] buf_floor[Cfg.NumNs],
    output logic [Cfg.NumNs-1:0] buf_ns_ok,
    input logic buf_alloc_valid,
    input ns_t buf_alloc_ns,
    output logic buf_alloc_ready,
    output buf_id_t buf_alloc_id,
    input logic buf_ref_valid,
    input buf_ref_t buf_ref,
    output logic alloc_clear,
    output buf_id_t alloc_clear_id
);

  localparam int unsigned ReaderWidth = 4;
  localparam int unsigned UseWidth = BufW + 1;
  localparam int unsigned IdWidth = $clog2(Cfg.NumBufs);

  typedef logic [ReaderWidth-1:0] readers_t;
  typedef logic [UseWidth-1:0] use_count_t;

  readers_t                        readers          [Cfg.NumBufs];
  ns_t                             owner            [Cfg.NumBufs];
  use_count_t                      ns_used          [  Cfg.NumNs];
  use_count_t                      ns_used_next     [  Cfg.NumNs];
  use_count_t                      shared_used;
  use_count_t                      shared_used_next;
  logic       [FreeCountWidth-1:0] free_count;
  logic       [FreeCountWidth-1:0] free_count_next;

  logic                            init_active;
  logic                            init_done;
  buf_id_t                         init_id;
  logic                            fifo_in_valid;
  logic                            fifo_in_ready;
  buf_id_t                         fifo_in_data;
  logic                            fifo_out_valid;
  buf_id_t                         fifo_out_data;
  logic       [FreeCountWidth-1:0] fifo_count;

  logic                            alloc;
  logic                            release_ref;
  logic                            hold_ref;
  logic                            freed;
  buf_id_t                         ref_id;
  readers_t                        ref_readers;
  ns_t                             freed_ns;
  logic                            alloc_shared;
  logic                            free_shared;

  assign ref_id          = buf_ref.buf_id;
  assign ref_readers     = readers[IdWidth'(ref_id)];
  assign hold_ref        = buf_ref_valid && buf_ref.op == BufHold;
  assign release_ref     = buf_ref_valid && buf_ref.op == BufRelease;
  assign freed           = release_ref && ref_readers == readers_t'(1);
  assign freed_ns        = owner[IdWidth'(ref_id)];

  assign alloc           = buf_alloc_valid && buf_alloc_ready;
  assign buf_alloc_ready = buf_ns_ok[buf_alloc_ns];
  assign buf_alloc_id    = fifo_out_data;
  assign alloc_clear     = alloc;
  assign alloc_clear_id  = fifo_out_data;

  // Free id FIFO, filled once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b0;
      init_done   <= 1'b0;
      init_id     <= '0;
    end else if (!init_active && !init_done) begin
      init_active <= 1'b1;
      init_done   <= 1'b1;
    end else if (init_active && fifo_in_ready) begin
      init_id <= init_id + 1'b1;
      if (32'(init_id) == PoolBufs - 1) init_active <= 1'b0;
    end
  end

  assign fifo_in_valid = init_active || freed;
  assign fifo_in_data  = init_active ? init_id : ref_id;

  cbg_fifo #(
      .payload_t(buf_id_t),
      .Depth    (Cfg.NumBufs)
  ) u_free_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(alloc),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // Reader counts and owners
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(Cfg.NumBufs); index++) begin
        readers[index] <= '0;
        owner[index]   <= '0;
      end
    end else begin
      if (hold_ref) readers[IdWidth'(ref_id)] <= ref_readers + 1'b1;
      if (release_ref) readers[IdWidth'(ref_id)] <= ref_readers - 1'b1;
      if (alloc) begin
        readers[IdWidth'(fifo_out_data)] <= readers_t'(1);
        owner[IdWidth'(fifo_out_data)]   <= buf_alloc_ns;
      end
    end
  end

  // Floor and shared pool accounting
  assign alloc_shared = ns_used[buf_alloc_ns] >= use_count_t'(buf_floor[buf_alloc_ns]);
  assign free_shared  = ns_used[freed_ns] > use_count_t'(buf_floor[freed_ns]);

  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) ns_used_next[ns] = ns_used[ns];
    shared_used_next = shared_used;
    free_count_next  = free_count;

    if (alloc && freed && buf_alloc_ns == freed_ns) begin
      free_count_next = free_count;
    end else begin
      if (alloc) begin
        ns_used_next[buf_alloc_ns] = ns_used[buf_alloc_ns] + 1'b1;
        if (alloc_shared) shared_used_next = shared_used_next + 1'b1;
      end
      if (freed) begin
        ns_used_next[freed_ns] = ns_used[freed_ns] - 1'b1;
        if (free_shared) shared_used_next = shared_used_next - 1'b1;
      end
    end

    if (init_active && fifo_in_ready) free_count_next = free_count_next + 1'b1;
    if (freed) free_count_next = free_count_next + 1'b1;
    if (alloc) free_count_next = free_count_next - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) ns_used[ns] <= '0;
      shared_used <= '0;
      free_count  <= '0;
      buf_ns_ok   <= '0;
    end else begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        ns_used[ns] <= ns_used_next[ns];
        buf_ns_ok[ns] <= init_done && !init_active && free_count_next != '0 &&
            (ns_used_next[ns] < use_count_t'(buf_floor[ns]) ||
             shared_used_next < use_count_t'(shared_bufs));
      end
      shared_used <= shared_used_next;
      free_count  <= free_count_next;
    end
  end

`ifndef SYNTHESIS
  // Allocation handshake
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> fifo_out_valid)
  else $error("allocation from an empty free list");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) == 32'(fifo_count))
  else $error("free count out of step with the free list");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> readers[IdWidth'(fifo_out_data)] == '0)
  else $error("allocated buffer still has readers");

  // Reader counts
  assert property (@(posedge clk) disable iff (!rst_n) buf_ref_valid |-> 32'(ref_id) < PoolBufs)
  else $error("reference to a buffer outside the pool");
  assert property (@(posedge clk) disable iff (!rst_n) release_ref |-> ref_readers != '0)
  else $error("release of a free buffer");
  assert property (@(posedge clk) disable iff (!rst_n) hold_ref |-> ref_readers != '0)
  else $error("hold on a free buffer");
  assert property (@(posedge clk) disable iff (!rst_n) hold_ref |-> ref_readers != '1)
  else $error("reader count overflow");
  assert property (@(posedge clk) disable iff (!rst_n) buf_ref_valid && alloc |-> ref_id != fifo_out_data)
  else $error("reference to the buffer being allocated");
  assert property (@(posedge clk) disable iff (!rst_n) freed |-> fifo_in_ready)
  else $error("free list full");
`endif

endmodule
