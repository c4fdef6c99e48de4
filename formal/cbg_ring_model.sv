// Memory copy of the free ring with the checks seen at the ring's ports
module cbg_ring_model
  import cbg_pkg::*;
#(
    parameter int unsigned MaxEntries = 12,
    parameter int unsigned ValueW = BlockW
) (
    input  logic       clk,
    input  logic       rst_n,
    input  dram_addr_t ring_base,
    input  block_t     ring_entries,
    input  logic       load_valid,
    input  block_t     load_head,
    input  block_t     load_tail,
    input  block_t     head,
    input  block_t     tail,
    input  logic       push_commit,
    input  block_t     push_block,
    input  logic       pop_valid,
    input  block_t     pop_block,
    input  logic       pop,
    input  logic       empty,
    input  logic       fetch_valid,
    input  logic       fetch_ready,
    input  dram_addr_t fetch_addr,
    input  logic       fill_valid,
    input  block_t     fill_junk,
    output line_t      fill_line
);

  localparam int unsigned EntriesPerLine = 8;
  localparam int unsigned IndexW = $clog2(MaxEntries);

  logic       [ValueW-1:0] mem          [MaxEntries];
  block_t                  occupancy;
  block_t                  pointer_span;
  logic                    read_pending;
  dram_addr_t              read_addr;
  block_t                  head_block;

  function automatic block_t distance(input block_t from, input block_t to, input block_t entries);
    return (to >= from) ? to - from : to + entries - from;
  endfunction

  assign pointer_span = distance(head, tail, ring_entries);
  assign head_block   = block_t'(mem[head[IndexW-1:0]]);

  // Pushes are written before their commit, so the model writes at the commit.
  // The prover starts the memory anywhere, and simulation from known values.
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (push_commit && rst_n) mem[tail[IndexW-1:0]] <= push_block[ValueW-1:0];
  end
`else
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < int'(MaxEntries); entry++) mem[entry] <= ValueW'(entry + 'h100);
    end else if (push_commit) begin
      mem[tail[IndexW-1:0]] <= push_block[ValueW-1:0];
    end
  end
`endif

  // Entries between head and tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else if (load_valid) begin
      occupancy <= distance(load_head, load_tail, ring_entries);
    end else begin
      occupancy <= occupancy + block_t'(push_commit) - block_t'(pop);
    end
  end

  // One line read at a time, answered from the memory copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_addr <= '0;
    end else if (fetch_valid && fetch_ready) begin
      read_pending <= 1'b1;
      read_addr <= fetch_addr;
    end else if (fill_valid) begin
      read_pending <= 1'b0;
    end
  end

  always_comb begin
    for (int slot = 0; slot < int'(EntriesPerLine); slot++) begin
      dram_addr_t byte_addr;
      dram_addr_t entry;
      byte_addr = read_addr + DramAddrW'(slot * 8);
      entry = (byte_addr - ring_base) >> 3;
      fill_line[64*slot+:64] = {24'(0), fill_junk};
      if (byte_addr >= ring_base && entry < DramAddrW'(ring_entries)) begin
        fill_line[64*slot+:64] = {24'(0), block_t'(mem[entry[IndexW-1:0]])};
      end
    end
  end

  // Contract of the map unit and the memory
  logic config_ok;
  logic load_ok;
  logic pop_ok;
  logic push_ok;
  logic fill_ok;

  assign config_ok = ring_entries >= block_t'(2) && ring_entries <= block_t'(MaxEntries) &&
      ring_base[2:0] == '0 && ring_base < dram_addr_t'(64 * 2);
  assign load_ok = !load_valid || (load_head < ring_entries && load_tail < ring_entries &&
      !pop && !push_commit);
  assign pop_ok = !pop || pop_valid;
  assign push_ok = !push_commit || occupancy + block_t'(2) <= ring_entries;
  assign fill_ok = !fill_valid || read_pending;

`ifdef FORMAL
  logic started = 1'b0;
  dram_addr_t first_base;
  block_t first_entries;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      first_base <= ring_base;
      first_entries <= ring_entries;
    end
  end

  assume property (@(posedge clk) config_ok);
  assume property (@(posedge clk) !started || (ring_base == first_base && ring_entries == first_entries));
  assume property (@(posedge clk) !rst_n || (load_ok && pop_ok && push_ok && fill_ok));
`else
  assert property (@(posedge clk) disable iff (!rst_n) config_ok && $stable(
      ring_base
  ) && $stable(
      ring_entries
  ))
  else $error("ring configuration out of range or changed");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load_ok)
  else $error("ring load out of range or beside a push or pop");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_ok)
  else $error("pop without a prefetched entry");
  assert property (@(posedge clk) disable iff (!rst_n) push_commit |-> push_ok)
  else $error("push to a full ring");
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_ok)
  else $error("ring line answer without a read");
`endif

  // Every pop takes the entry at the head
  assert property (@(posedge clk) !rst_n || !pop || pop_block == head_block);

  // Head and tail span exactly the entries on the ring
  assert property (@(posedge clk) !rst_n || pointer_span == occupancy);

  // Empty ring reports empty
  assert property (@(posedge clk) !rst_n || occupancy != '0 || (empty && !pop_valid));

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_block == head_block)
  else $error("popped block %0h, ring entry %0d holds %0h", pop_block, head, head_block);
  assert property (@(posedge clk) disable iff (!rst_n) pointer_span == occupancy)
  else $error("ring pointers span %0d entries, %0d are on the ring", pointer_span, occupancy);
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == '0 |-> empty && !pop_valid)
  else $error("empty ring not reported empty");
`endif

endmodule
