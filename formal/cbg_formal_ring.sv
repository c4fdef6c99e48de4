// Free ring with free inputs for the prover
module cbg_formal_ring
  import cbg_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned MaxEntries = 5,
    parameter int unsigned RingEntries = 5,
    parameter int unsigned RingBase = 40,
    parameter int unsigned ValueW = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                load_valid,
    input block_t              load_head,
    input block_t              load_tail,
    input logic                push_commit,
    input logic   [ValueW-1:0] push_value,
    input logic                pop,
    input logic                fetch_ready,
    input logic                fill_valid,
    input logic   [ValueW-1:0] junk_value
);

  // Narrow block values keep the FIFO and line small for the solver
  dram_addr_t ring_base;
  block_t     ring_entries;
  block_t     push_block;
  block_t     fill_junk;

  assign ring_base = dram_addr_t'(RingBase);
  assign ring_entries = block_t'(RingEntries);
  assign push_block = block_t'(push_value);
  assign fill_junk = block_t'(junk_value);

  block_t     head;
  block_t     tail;
  logic       pop_valid;
  block_t     pop_block;
  logic       empty;
  logic       fetch_valid;
  dram_addr_t fetch_addr;
  line_t      fill_line;

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_map_ring #(
      .Depth(Depth)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_base   (ring_base),
      .ring_entries(ring_entries),
      .load_valid  (load_valid),
      .load_head   (load_head),
      .load_tail   (load_tail),
      .head        (head),
      .tail        (tail),
      .push_commit (push_commit),
      .pop_valid   (pop_valid),
      .pop_block   (pop_block),
      .pop         (pop),
      .empty       (empty),
      .fetch_valid (fetch_valid),
      .fetch_ready (fetch_ready),
      .fetch_addr  (fetch_addr),
      .fill_valid  (fill_valid),
      .fill_line   (fill_line)
  );

  cbg_ring_model #(
      .MaxEntries(MaxEntries),
      .ValueW    (ValueW)
  ) u_model (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_base   (ring_base),
      .ring_entries(ring_entries),
      .load_valid  (load_valid),
      .load_head   (load_head),
      .load_tail   (load_tail),
      .head        (head),
      .tail        (tail),
      .push_commit (push_commit),
      .push_block  (push_block),
      .pop_valid   (pop_valid),
      .pop_block   (pop_block),
      .pop         (pop),
      .empty       (empty),
      .fetch_valid (fetch_valid),
      .fetch_ready (fetch_ready),
      .fetch_addr  (fetch_addr),
      .fill_valid  (fill_valid),
      .fill_junk   (fill_junk),
      .fill_line   (fill_line)
  );

`ifdef FORMAL
  // Whole wrap from reset
  logic   loaded;
  block_t pops;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      pops   <= '0;
    end else begin
      if (load_valid) loaded <= 1'b1;
      if (pop) pops <= pops + 1'b1;
    end
  end

  cover property (@(posedge clk) rst_n && !loaded && pops == block_t'(RingEntries) && pop);
`endif

  // Induction invariants
  cbg_ring_held_invariants #(
      .Depth     (Depth),
      .MaxEntries(MaxEntries),
      .ValueW    (ValueW)
  ) u_held (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring_base    (ring_base),
      .ring_entries (ring_entries),
      .head         (u_dut.head),
      .tail         (u_dut.tail),
      .fetch_ptr    (u_dut.fetch_ptr),
      .fetch_busy   (u_dut.fetch_busy),
      .fetch_drop   (u_dut.fetch_drop),
      .pending_first(u_dut.pending_first),
      .pending_count(u_dut.pending_count),
      .unpack_line  (u_dut.unpack_line),
      .unpack_sel   (u_dut.unpack_sel),
      .unpack_left  (u_dut.unpack_left),
      .fifo_mem     (u_dut.fifo_mem),
      .fifo_wr_ptr  (u_dut.fifo_wr_ptr),
      .fifo_rd_ptr  (u_dut.fifo_rd_ptr),
      .fifo_count   (u_dut.fifo_count),
      .mem          (u_model.mem),
      .occupancy    (u_model.occupancy),
      .read_pending (u_model.read_pending),
      .read_addr    (u_model.read_addr)
  );

endmodule
