// Free ring entries held in the prefetch path against the memory copy
module cbg_ring_held_invariants
  import cbg_pkg::*;
#(
    parameter  int unsigned Depth      = 16,
    parameter  int unsigned MaxEntries = 12,
    parameter  int unsigned ValueW     = BlockW,
    localparam int unsigned PtrW       = $clog2(Depth),
    localparam int unsigned FillW      = $clog2(Depth + 1),
    localparam int unsigned IndexW     = $clog2(MaxEntries)
) (
    input logic clk,
    input logic rst_n,
    input dram_addr_t ring_base,
    input block_t ring_entries,

    // Ring
    input block_t             head,
    input block_t             tail,
    input block_t             fetch_ptr,
    input logic               fetch_busy,
    input logic               fetch_drop,
    input logic   [      2:0] pending_first,
    input logic   [      3:0] pending_count,
    input line_t              unpack_line,
    input logic   [      2:0] unpack_sel,
    input logic   [      3:0] unpack_left,
    input block_t             fifo_mem     [Depth],
    input logic   [ PtrW-1:0] fifo_wr_ptr,
    input logic   [ PtrW-1:0] fifo_rd_ptr,
    input logic   [FillW-1:0] fifo_count,

    // Memory copy
    input logic       [ValueW-1:0] mem         [MaxEntries],
    input block_t                  occupancy,
    input logic                    read_pending,
    input dram_addr_t              read_addr
);

  localparam int unsigned EntriesPerLine = 8;

  function automatic block_t wrap(input block_t index);
    block_t result;
    result = index;
    for (int turn = 0; turn < 3; turn++) begin
      if (result >= ring_entries) result = result - ring_entries;
    end
    return result;
  endfunction

  function automatic block_t ring_value(input block_t index);
    return block_t'(mem[IndexW'(wrap(index))]);
  endfunction

  // Pointers in range and one read at a time
  logic pointers_ok;

  assign pointers_ok = head < ring_entries && tail < ring_entries && occupancy < ring_entries &&
      32'(fifo_count) <= Depth && fifo_wr_ptr == fifo_rd_ptr + PtrW'(fifo_count) &&
      fetch_busy == read_pending && (!fetch_drop || fetch_busy) &&
      (!fetch_busy || unpack_left == '0);

  // The read in flight starts where the prefetch pointer stood before it and
  // stops at the end of the ring
  block_t     read_start;
  dram_addr_t read_byte;
  logic       read_ok;

  assign read_start = wrap(fetch_ptr + ring_entries - block_t'(pending_count));
  assign read_byte = ring_base + DramAddrW'({read_start, 3'b0});
  assign read_ok = !fetch_busy || fetch_drop ||
      (pending_count != '0 && 32'(pending_first) + 32'(pending_count) <= EntriesPerLine &&
       read_start + block_t'(pending_count) <= ring_entries &&
       read_addr == {read_byte[DramAddrW-1:6], 6'b0} && pending_first == read_byte[5:3] &&
       read_byte[2:0] == '0);

  // Line being unpacked, then the FIFO, each entry equal to the ring entry it stands for
  logic unpack_ok;
  logic fifo_ok;

  always_comb begin
    unpack_ok = unpack_left == '0 || 32'(unpack_sel) + 32'(unpack_left) <= EntriesPerLine;
    for (int slot = 0; slot < int'(EntriesPerLine); slot++) begin
      if (slot >= int'(unpack_sel) && slot < int'(unpack_sel) + int'(unpack_left) &&
          unpack_line[64*slot+:BlockW] != ring_value(
              head + block_t'(fifo_count) + block_t'(slot) - block_t'(unpack_sel)
          )) begin
        unpack_ok = 1'b0;
      end
    end

    fifo_ok = 1'b1;
    for (int slot = 0; slot < int'(Depth); slot++) begin
      if (slot < int'(fifo_count) && fifo_mem[fifo_rd_ptr+PtrW'(slot)] != ring_value(
              head + block_t'(slot)
          )) begin
        fifo_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  assert property (@(posedge clk) !rst_n || pointers_ok);
  assert property (@(posedge clk) !rst_n || read_ok);
  assert property (@(posedge clk) !rst_n || unpack_ok);
  assert property (@(posedge clk) !rst_n || fifo_ok);
`else
  assert property (@(posedge clk) disable iff (!rst_n) pointers_ok)
  else $error("ring pointers out of range or read state lost");
  assert property (@(posedge clk) disable iff (!rst_n) read_ok)
  else $error("ring read in flight does not start at the prefetch pointer");
  assert property (@(posedge clk) disable iff (!rst_n) unpack_ok)
  else $error("unpacked ring line differs from the ring");
  assert property (@(posedge clk) disable iff (!rst_n) fifo_ok)
  else $error("prefetch FIFO differs from the ring");
`endif

endmodule
