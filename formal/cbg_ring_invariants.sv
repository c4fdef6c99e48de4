// Prefetch invariants of the free ring, bound into cbg_map_ring
module cbg_ring_invariants
  import cbg_pkg::*;
#(
    parameter  int unsigned Depth = 16,
    localparam int unsigned FillW = $clog2(Depth + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input block_t             ring_entries,
    input block_t             head,
    input block_t             tail,
    input block_t             fetch_ptr,
    input logic               fetch_valid,
    input logic   [      3:0] fetch_count,
    input logic               fetch_busy,
    input logic               fetch_drop,
    input logic   [      3:0] pending_count,
    input logic   [      3:0] unpack_left,
    input logic   [FillW-1:0] fifo_count
);

  function automatic block_t distance(input block_t from, input block_t to, input block_t entries);
    return (to >= from) ? to - from : to + entries - from;
  endfunction

  block_t fetched;
  block_t on_ring;
  block_t unfetched;
  block_t held;

  assign fetched = distance(head, fetch_ptr, ring_entries);
  assign on_ring = distance(head, tail, ring_entries);
  assign unfetched = distance(fetch_ptr, tail, ring_entries);
  assign held = block_t'(fifo_count) + block_t'(unpack_left) +
      ((fetch_busy && !fetch_drop) ? block_t'(pending_count) : '0);

  // Prefetch stays between head and tail
  assert property (@(posedge clk) !rst_n || (fetch_ptr < ring_entries && fetched <= on_ring));
  assert property (@(posedge clk) !rst_n || !fetch_valid ||
                   (fetch_count != '0 && block_t'(fetch_count) <= unfetched));

  // Entries read but not yet taken sit in the read, the unpacker or the FIFO
  assert property (@(posedge clk) !rst_n || held == fetched);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) fetched <= on_ring)
  else $error("ring prefetch pointer past the tail");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |->
                   fetch_count != '0 && block_t'(fetch_count) <= unfetched)
  else $error("ring read of %0d entries with %0d left below the tail", fetch_count, unfetched);
  assert property (@(posedge clk) disable iff (!rst_n) held == fetched)
  else $error("ring prefetch holds %0d entries for %0d read", held, fetched);
`endif

endmodule
