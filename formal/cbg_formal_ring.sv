// Free ring with free inputs for the prover
module cbg_formal_ring
  import cbg_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned MaxEntries = 12,
    parameter int unsigned RingEntries = 11,
    parameter int unsigned RingBase = 24,
    parameter int unsigned ValueW = 4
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
      .MaxEntries(MaxEntries)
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

  // Induction invariants. They tie the prefetch FIFO, the line being
  // unpacked and the read in flight to the memory copy of the ring.
  localparam int unsigned EntriesPerLine = 8;

  function automatic block_t wrap(input block_t index);
    block_t result;
    result = index;
    for (int turn = 0; turn < 3; turn++) begin
      if (result >= block_t'(RingEntries)) result = result - block_t'(RingEntries);
    end
    return result;
  endfunction

  block_t     ring_copy   [RingEntries];
  block_t     fifo_copy   [      Depth];
  block_t     read_start;
  dram_addr_t read_byte;
  logic       pointers_ok;
  logic       read_ok;
  logic       unpack_ok;
  logic       fifo_ok;

  always_comb begin
    for (int entry = 0; entry < int'(RingEntries); entry++) ring_copy[entry] = u_model.mem[entry];
    for (int entry = 0; entry < int'(Depth); entry++) fifo_copy[entry] = u_dut.fifo_mem[entry];
  end

  assign pointers_ok = u_dut.head < ring_entries && u_dut.tail < ring_entries &&
      u_model.occupancy < ring_entries && 32'(u_dut.fifo_count) <= Depth &&
      u_dut.fifo_wr_ptr == u_dut.fifo_rd_ptr + u_dut.fifo_count[$clog2(
      Depth
  )-1:0] && u_dut.fetch_busy == u_model.read_pending && (!u_dut.fetch_drop || u_dut.fetch_busy) &&
      (!u_dut.fetch_busy || u_dut.unpack_left == '0);

  // The read in flight starts where the prefetch pointer stood before it and
  // stops at the end of the ring
  assign read_start = wrap(u_dut.fetch_ptr + ring_entries - block_t'(u_dut.pending_count));
  assign read_byte = ring_base + DramAddrW'({read_start, 3'b0});
  assign read_ok = !u_dut.fetch_busy || u_dut.fetch_drop ||
      (u_dut.pending_count != '0 && 32'(u_dut.pending_first) + 32'(u_dut.pending_count) <= 8 &&
       32'(read_start) + 32'(u_dut.pending_count) <= RingEntries &&
       u_model.read_addr == {read_byte[DramAddrW-1:6], 6'b0} &&
       u_dut.pending_first == read_byte[5:3]);

  always_comb begin
    unpack_ok = u_dut.unpack_left == '0 ||
        32'(u_dut.unpack_sel) + 32'(u_dut.unpack_left) <= EntriesPerLine;
    for (int slot = 0; slot < int'(EntriesPerLine); slot++) begin
      if (slot >= int'(u_dut.unpack_sel) && slot < int'(u_dut.unpack_sel) + int'(u_dut.unpack_left) &&
          u_dut.unpack_line[64*slot+:BlockW] != ring_copy[wrap(
              u_dut.head+block_t'(u_dut.fifo_count)+block_t'(slot)-block_t'(u_dut.unpack_sel)
          )]) begin
        unpack_ok = 1'b0;
      end
    end
    fifo_ok = 1'b1;
    for (int slot = 0; slot < int'(Depth); slot++) begin
      if (slot < int'(u_dut.fifo_count) &&
          fifo_copy[3'(u_dut.fifo_rd_ptr + 3'(slot))] != ring_copy[wrap(
              u_dut.head+block_t'(slot)
          )]) begin
        fifo_ok = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) !rst_n || pointers_ok);
  assert property (@(posedge clk) !rst_n || read_ok);
  assert property (@(posedge clk) !rst_n || unpack_ok);
  assert property (@(posedge clk) !rst_n || fifo_ok);
`endif

endmodule
