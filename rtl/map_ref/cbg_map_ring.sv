// Free-block ring pointers and the prefetch of ring lines into a small FIFO.
// The committed head passes an entry only when an allocation takes it, and
// a prefetch read covers only entries below the tail as it stood at the
// issue, so a push to the line being read is never half seen.
module cbg_map_ring
  import cbg_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input logic clk,
    input logic rst_n,
    input dram_addr_t ring_base,
    input block_t ring_entries,
    input logic load_valid,
    input block_t load_head,
    input block_t load_tail,
    output block_t head,
    output block_t tail,
    input logic push_commit,
    output logic pop_valid,
    output block_t pop_block,
    input logic pop,
    output logic empty,
    output logic fetch_valid,
    input logic fetch_ready,
    output dram_addr_t fetch_addr,
    input logic fill_valid,
    input line_t fill_line
);

  localparam int unsigned EntriesPerLine = 8;
  localparam int unsigned EntrySelW = $clog2(EntriesPerLine);
  localparam int unsigned EntryBits = 64;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned FillW = $clog2(Depth + 1);

  typedef logic [EntrySelW-1:0] entry_sel_t;
  typedef logic [EntrySelW:0] entry_count_t;

  function automatic block_t ring_next(input block_t index, input block_t step,
                                       input block_t entries);
    block_t sum;
    sum = index + step;
    return (sum >= entries) ? sum - entries : sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  block_t       fetch_ptr;
  logic         fetch_busy;
  logic         fetch_drop;
  logic         fetch_fire;
  entry_count_t fetch_count;
  entry_sel_t   fetch_first;
  block_t       fetch_span;
  block_t       fetch_to_end;
  dram_addr_t   fetch_byte_addr;

  assign fetch_byte_addr = ring_base + DramAddrW'({fetch_ptr, 3'b0});
  assign fetch_first = fetch_byte_addr[3+:EntrySelW];
  assign fetch_span = (tail >= fetch_ptr) ? tail - fetch_ptr : tail + ring_entries - fetch_ptr;
  assign fetch_to_end = ring_entries - fetch_ptr;

  // Entries taken by one read: to the end of the line, the tail or the wrap
  always_comb begin
    fetch_count = entry_count_t'(EntriesPerLine) - entry_count_t'(fetch_first);
    if (fetch_span < block_t'(fetch_count)) fetch_count = entry_count_t'(fetch_span);
    if (fetch_to_end < block_t'(fetch_count)) fetch_count = entry_count_t'(fetch_to_end);
  end

  // ---------------------------------------------------------------------------
  // Line unpack and FIFO
  // ---------------------------------------------------------------------------

  line_t                    unpack_line;
  entry_sel_t               unpack_sel;
  entry_count_t             unpack_left;
  entry_sel_t               pending_first;
  entry_count_t             pending_count;
  logic                     push_entry;

  block_t                   fifo_mem      [Depth];
  logic         [ PtrW-1:0] fifo_wr_ptr;
  logic         [ PtrW-1:0] fifo_rd_ptr;
  logic         [FillW-1:0] fifo_count;

  assign push_entry = unpack_left != '0;
  assign pop_valid = fifo_count != '0;
  assign pop_block = fifo_mem[fifo_rd_ptr];
  assign empty = head == tail;

  assign fetch_valid = !fetch_busy && !push_entry && (fetch_ptr != tail) &&
      (32'(fifo_count) + EntriesPerLine <= Depth) && !load_valid;
  assign fetch_addr = {fetch_byte_addr[DramAddrW-1:6], 6'b0};
  assign fetch_fire = fetch_valid && fetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      fetch_ptr <= '0;
      fetch_busy <= 1'b0;
      fetch_drop <= 1'b0;
      pending_first <= '0;
      pending_count <= '0;
      unpack_sel <= '0;
      unpack_left <= '0;
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count <= '0;
    end else if (load_valid) begin
      head <= load_head;
      tail <= load_tail;
      fetch_ptr <= load_head;
      // A read answered in the load cycle is over; one still out is dropped
      if (fill_valid) begin
        fetch_busy <= 1'b0;
        fetch_drop <= 1'b0;
      end else begin
        fetch_drop <= fetch_busy;
      end
      unpack_left <= '0;
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (push_commit) tail <= ring_next(tail, block_t'(1), ring_entries);
      if (pop) head <= ring_next(head, block_t'(1), ring_entries);

      // Read of the next line
      if (fetch_fire) begin
        fetch_busy <= 1'b1;
        fetch_ptr <= ring_next(fetch_ptr, block_t'(fetch_count), ring_entries);
        pending_first <= fetch_first;
        pending_count <= fetch_count;
      end

      // A read issued before a ring load is answered and dropped
      if (fill_valid) begin
        fetch_busy <= 1'b0;
        fetch_drop <= 1'b0;
        if (!fetch_drop) begin
          unpack_sel  <= pending_first;
          unpack_left <= pending_count;
        end
      end else if (push_entry) begin
        unpack_sel  <= unpack_sel + 1'b1;
        unpack_left <= unpack_left - 1'b1;
      end

      if (push_entry) fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      if (pop) fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      fifo_count <= fifo_count + FillW'(push_entry) - FillW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) unpack_line <= fill_line;
    if (push_entry && !load_valid) begin
      fifo_mem[fifo_wr_ptr] <= unpack_line[EntryBits*unpack_sel+:BlockW];
    end
  end

  logic unused_bits;
  assign unused_bits = ^fetch_byte_addr[2:0];

`ifndef SYNTHESIS
  // FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= Depth)
  else $error("prefetch FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_valid)
  else $error("pop of an empty prefetch FIFO");

  // One read in flight, and its line unpacked before the next
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fetch_busy && !push_entry)
  else $error("ring line answered without a read in flight");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid && !fetch_ready && !load_valid
                   |=> fetch_valid || load_valid)
  else $error("ring read withdrawn");
`endif

endmodule
