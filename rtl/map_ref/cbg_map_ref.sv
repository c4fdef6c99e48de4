// L2P tables, block table with reference counts, and the free-block ring, all
// as read-modify-writes of 64-byte lines through the metadata cache. Each
// request takes one of OpSlots slots and waits only for older slots that
// lock its line, so operations on other lines run side by side. A line lock
// is dropped when the line write is issued, because the cache keeps the
// accesses to one line in order. Allocations are answered from the ring
// prefetch FIFO.
module cbg_map_ref
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type map_req_t = cbg_pkg::map_req_t,
    parameter type map_rsp_t = cbg_pkg::map_rsp_t,
    parameter type mc_req_t = cbg_pkg::mc_req_t,
    parameter type mc_rsp_t = cbg_pkg::mc_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input glb_cfg_t glb_cfg,
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    input logic ring_load_valid,
    input block_t ring_load_head,
    input block_t ring_load_tail,
    output block_t ring_head,
    output block_t ring_tail,
    input logic req_valid,
    output logic req_ready,
    input map_req_t req,
    output logic rsp_valid,
    input logic rsp_ready,
    output map_rsp_t rsp,
    output logic mc_req_valid,
    input logic mc_req_ready,
    output mc_req_t mc_req,
    input logic mc_rsp_valid,
    output logic mc_rsp_ready,
    input mc_rsp_t mc_rsp
);

  localparam int unsigned OpSlots = 8;
  localparam int unsigned OpIdW = $clog2(OpSlots);
  localparam int unsigned LineAddrW = DramAddrW - 6;
  localparam int unsigned PrefetchDepth = 16;

  // Entry fields
  localparam int unsigned L2pBits = 64;
  localparam int unsigned BlkBits = 128;
  localparam int unsigned BlkLocLsb = 36;
  localparam int unsigned BlkLocW = 38;
  localparam int unsigned MapStateLsb = 40;

  // Cache ids: bit 7 marks a ring prefetch, then slot and write flag
  localparam int unsigned IdRingBit = 7;
  localparam int unsigned IdSlotLsb = 4;
  localparam int unsigned IdWriteBit = 3;

  typedef logic [OpIdW-1:0] op_id_t;
  typedef logic [OpSlots-1:0] op_mask_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [2:0] {
    SlotFree,
    SlotWait,
    SlotRead,
    SlotReadWait,
    SlotWrite,
    SlotWriteWait,
    SlotRespond
  } slot_state_e;

  typedef struct packed {
    tag_t       tag;
    map_op_e    op;
    dom_t       domain;
    l2p_entry_t entry;
    block_t     block;
    index_loc_t loc;
    dram_addr_t addr;
    logic       writer;
    logic       push;
  } op_ctx_t;

  // Block table location field order is {slot, bucket, kind}
  function automatic index_loc_t loc_from_entry(input logic [BlkLocW-1:0] bits);
    index_loc_t loc;
    loc.kind   = loc_kind_e'(bits[1:0]);
    loc.bucket = bits[31:2];
    loc.slot   = bits[37:32];
    return loc;
  endfunction

  function automatic logic [BlkLocW-1:0] loc_to_entry(input index_loc_t loc);
    return {loc.slot, loc.bucket, loc.kind};
  endfunction

  // ---------------------------------------------------------------------------
  // Free ring
  // ---------------------------------------------------------------------------

  logic        ring_pop_valid;
  block_t      ring_pop_block;
  logic        ring_pop;
  logic        ring_empty;
  logic        ring_fetch_valid;
  logic        ring_fetch_ready;
  dram_addr_t  ring_fetch_addr;
  logic        ring_fill_valid;
  logic        ring_push_commit;

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  slot_state_e slot_state       [OpSlots];
  op_ctx_t     slot_ctx         [OpSlots];
  op_mask_t    slot_deps        [OpSlots];
  logic        slot_locked      [OpSlots];
  line_t       slot_line        [OpSlots];
  map_result_e slot_result      [OpSlots];

  op_mask_t    free_vec;
  op_mask_t    release_vec;
  op_id_t      alloc_id;
  logic        alloc_fire;
  logic        alloc_stall;
  logic        alloc_ring_empty;
  op_ctx_t     alloc_ctx;
  op_mask_t    alloc_conflicts;
  dram_addr_t  l2p_addr;
  dram_addr_t  blk_addr;

  always_comb begin
    free_vec = '0;
    alloc_id = '0;
    for (int slot = OpSlots - 1; slot >= 0; slot--) begin
      free_vec[slot] = slot_state[slot] == SlotFree;
      if (slot_state[slot] == SlotFree) alloc_id = op_id_t'(slot);
    end
  end

  // An allocation waits only for a prefetch in flight, never for pushes
  assign alloc_stall = (req.op == MapAlloc) && !ring_pop_valid && !ring_empty;
  assign alloc_ring_empty = (req.op == MapAlloc) && !ring_pop_valid;
  assign req_ready = (free_vec != '0) && !alloc_stall && !ring_load_valid;
  assign alloc_fire = req_valid && req_ready;
  assign ring_pop = alloc_fire && (req.op == MapAlloc) && ring_pop_valid;

  // Request decode
  assign l2p_addr = ns_cfg[req.ns].l2p_base + DramAddrW'({req.chunk, 3'b0});

  always_comb begin
    alloc_ctx.tag = req.tag;
    alloc_ctx.op = req.op;
    alloc_ctx.domain = req.domain;
    alloc_ctx.entry = req.entry;
    alloc_ctx.block = (req.op == MapAlloc) ? ring_pop_block : req.block;
    alloc_ctx.loc = req.loc;
    alloc_ctx.writer = req.op != MapL2pLookup;
    alloc_ctx.push = req.op == MapPush;
    blk_addr = glb_cfg.blk_table_base + DramAddrW'({alloc_ctx.block, 4'b0});
    if ((req.op == MapL2pLookup) || (req.op == MapL2pUpdate)) begin
      alloc_ctx.addr = l2p_addr;
    end else begin
      alloc_ctx.addr = blk_addr;
    end
  end

  // Older slots on the same line, and older pushes for a push
  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      if (alloc_ctx.push || slot_ctx[slot].push) begin
        alloc_conflicts[slot] = slot_locked[slot] && alloc_ctx.push && slot_ctx[slot].push;
      end else begin
        alloc_conflicts[slot] = slot_locked[slot] && (alloc_ctx.writer || slot_ctx[slot].writer) &&
            (slot_ctx[slot].addr[DramAddrW-1:6] == alloc_ctx.addr[DramAddrW-1:6]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cache requests
  // ---------------------------------------------------------------------------

  op_mask_t   issue_want;
  logic       issue_gnt_valid;
  op_mask_t   issue_gnt;
  op_id_t     issue_id;
  logic       issue_valid;
  logic       issue_ready;
  logic       issue_fire;
  logic       issue_ring;
  logic       issue_is_write;
  op_ctx_t    issue_ctx;
  dram_addr_t issue_addr;
  dram_addr_t push_addr;
  mc_req_t    issue_req;

  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      issue_want[slot] = (slot_state[slot] == SlotRead) || (slot_state[slot] == SlotWrite);
    end
  end

  cbg_rr_arb #(
      .Requesters(OpSlots)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(issue_want),
      .hold(1'b0),
      .accept(issue_fire && !issue_ring),
      .gnt_valid(issue_gnt_valid),
      .gnt(issue_gnt),
      .gnt_index(issue_id)
  );

  // Pushes are one at a time, so a push reads the line of the tail as it is now
  assign push_addr = glb_cfg.ring_base + DramAddrW'({ring_tail, 3'b0});
  assign issue_ring = ring_fetch_valid;
  assign issue_ctx = slot_ctx[issue_id];
  assign issue_is_write = slot_state[issue_id] == SlotWrite;
  assign issue_addr = (issue_ctx.push && !issue_is_write) ? push_addr : issue_ctx.addr;

  always_comb begin
    issue_req = '0;
    if (issue_ring) begin
      issue_req.id[IdRingBit] = 1'b1;
      issue_req.addr = ring_fetch_addr;
    end else begin
      issue_req.id[IdSlotLsb+:OpIdW] = issue_id;
      issue_req.id[IdWriteBit] = issue_is_write;
      issue_req.op = issue_is_write ? McWrite : McRead;
      issue_req.addr = {issue_addr[DramAddrW-1:6], 6'b0};
      issue_req.domain = issue_ctx.domain;
      issue_req.wdata = slot_line[issue_id];
    end
  end

  assign issue_valid = issue_ring || issue_gnt_valid;
  assign issue_fire = issue_valid && issue_ready;
  assign ring_fetch_ready = issue_ready;

  cbg_skid #(
      .payload_t(mc_req_t)
  ) u_mc_req_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid),
      .in_ready(issue_ready),
      .in_data(issue_req),
      .out_valid(mc_req_valid),
      .out_ready(mc_req_ready),
      .out_data(mc_req)
  );

  // ---------------------------------------------------------------------------
  // Cache responses and the modify step
  // ---------------------------------------------------------------------------

  logic                      resp_valid_q;
  mc_rsp_t                   resp_q;
  op_id_t                    resp_id;
  logic                      resp_is_ring;
  op_ctx_t                   resp_ctx;
  logic        [        2:0] resp_l2p_sel;
  logic        [        1:0] resp_blk_sel;
  logic        [L2pBits-1:0] resp_l2p;
  logic        [BlkBits-1:0] resp_blk;
  count_t                    resp_count;

  line_t                     modify_line;
  map_result_e               modify_result;
  logic                      modify_write;
  l2p_entry_t                modify_entry;
  index_loc_t                modify_loc;

  assign mc_rsp_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= mc_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mc_rsp_valid) resp_q <= mc_rsp;
  end

  assign resp_id = resp_q.id[IdSlotLsb+:OpIdW];
  assign resp_is_ring = resp_q.id[IdRingBit];
  assign resp_ctx = slot_ctx[resp_id];
  assign resp_l2p_sel = resp_ctx.addr[5:3];
  assign resp_blk_sel = resp_ctx.addr[5:4];
  assign resp_l2p = resp_q.rdata[L2pBits*resp_l2p_sel+:L2pBits];
  assign resp_blk = resp_q.rdata[BlkBits*resp_blk_sel+:BlkBits];
  assign resp_count = resp_blk[CountW-1:0];
  assign ring_fill_valid = resp_valid_q && resp_is_ring;

  always_comb begin
    modify_line = resp_q.rdata;
    modify_result = MapOk;
    modify_write = 1'b1;
    modify_entry = l2p_entry_t'(resp_l2p[MapStateLsb+1:0]);
    modify_loc = resp_ctx.loc;

    case (resp_ctx.op)
      MapL2pLookup: begin
        modify_write = 1'b0;
      end

      MapL2pUpdate: begin
        modify_line[L2pBits*resp_l2p_sel+:L2pBits] = L2pBits'(resp_ctx.entry);
      end

      MapPin: begin
        if (resp_count == '0) begin
          modify_result = MapDying;
          modify_write  = 1'b0;
        end else if (resp_count == '1) begin
          modify_result = MapSaturated;
          modify_write  = 1'b0;
        end else begin
          modify_line[BlkBits*resp_blk_sel+:CountW] = resp_count + 1'b1;
        end
      end

      MapDecrement: begin
        modify_loc = loc_from_entry(resp_blk[BlkLocLsb+:BlkLocW]);
        if (resp_count == '0) begin
          modify_result = MapError;
          modify_write  = 1'b0;
        end else begin
          if (resp_count == count_t'(1)) modify_result = MapReachedZero;
          modify_line[BlkBits*resp_blk_sel+:CountW] = resp_count - 1'b1;
        end
      end

      MapSetLoc: begin
        modify_line[BlkBits*resp_blk_sel+BlkLocLsb+:BlkLocW] = loc_to_entry(resp_ctx.loc);
      end

      MapAlloc: begin
        modify_loc = '{kind: LocNone, bucket: '0, slot: '0};
        modify_line[BlkBits*resp_blk_sel+:BlkBits] = BlkBits'({
          loc_to_entry(modify_loc), resp_ctx.domain, count_t'(1)
        });
      end

      default: begin
        modify_line[L2pBits*resp_l2p_sel+:L2pBits] = L2pBits'(resp_ctx.block);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  op_mask_t rsp_want;
  logic     rsp_gnt_valid;
  op_mask_t rsp_gnt;
  op_id_t   rsp_id;
  logic     rsp_in_ready;
  logic     rsp_fire;
  map_rsp_t rsp_data;

  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      rsp_want[slot] = slot_state[slot] == SlotRespond;
    end
  end

  cbg_rr_arb #(
      .Requesters(OpSlots)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_want),
      .hold(1'b0),
      .accept(rsp_fire),
      .gnt_valid(rsp_gnt_valid),
      .gnt(rsp_gnt),
      .gnt_index(rsp_id)
  );

  assign rsp_fire = rsp_gnt_valid && rsp_in_ready;

  always_comb begin
    rsp_data = '0;
    rsp_data.tag = slot_ctx[rsp_id].tag;
    rsp_data.result = slot_result[rsp_id];
    rsp_data.entry = slot_ctx[rsp_id].entry;
    rsp_data.block = slot_ctx[rsp_id].block;
    rsp_data.loc = slot_ctx[rsp_id].loc;
  end

  cbg_skid #(
      .payload_t(map_rsp_t)
  ) u_rsp_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_gnt_valid),
      .in_ready(rsp_in_ready),
      .in_data(rsp_data),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data(rsp)
  );

  // ---------------------------------------------------------------------------
  // Slot updates
  // ---------------------------------------------------------------------------

  logic resp_for_slot;
  logic write_issued;

  assign resp_for_slot = resp_valid_q && !resp_is_ring;
  assign write_issued = issue_fire && !issue_ring && issue_is_write;
  assign ring_push_commit = write_issued && issue_ctx.push;

  // Locks end at the write issue, or at the read answer when nothing is written
  always_comb begin
    release_vec = '0;
    if (write_issued) release_vec[issue_id] = 1'b1;
    if (resp_for_slot && !(resp_q.op == McWrite) && !modify_write) release_vec[resp_id] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < OpSlots; slot++) begin
        slot_state[slot]  <= SlotFree;
        slot_deps[slot]   <= '0;
        slot_locked[slot] <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < OpSlots; slot++) begin
        slot_deps[slot] <= slot_deps[slot] & ~release_vec;
        if (release_vec[slot]) slot_locked[slot] <= 1'b0;
        if ((slot_state[slot] == SlotWait) && ((slot_deps[slot] & ~release_vec) == '0)) begin
          slot_state[slot] <= SlotRead;
        end
      end

      // Issue
      if (issue_fire && !issue_ring) begin
        slot_state[issue_id] <= issue_is_write ? SlotWriteWait : SlotReadWait;
      end

      // Answers
      if (resp_for_slot) begin
        if ((resp_q.op == McWrite)) begin
          slot_state[resp_id] <= SlotRespond;
        end else begin
          slot_state[resp_id] <= modify_write ? SlotWrite : SlotRespond;
        end
      end

      // Response sent
      if (rsp_fire) slot_state[rsp_id] <= SlotFree;

      // New operation
      if (alloc_fire) begin
        slot_state[alloc_id]  <= alloc_ring_empty ? SlotRespond : SlotWait;
        slot_deps[alloc_id]   <= alloc_ring_empty ? '0 : alloc_conflicts & ~release_vec;
        slot_locked[alloc_id] <= !alloc_ring_empty;
      end
    end
  end

  // Slot data
  always_ff @(posedge clk) begin
    if (issue_fire && !issue_ring && !issue_is_write && issue_ctx.push) begin
      slot_ctx[issue_id].addr <= push_addr;
    end

    if (resp_for_slot && !(resp_q.op == McWrite)) begin
      slot_line[resp_id] <= modify_line;
      slot_result[resp_id] <= modify_result;
      slot_ctx[resp_id].loc <= modify_loc;
      if ((resp_ctx.op == MapL2pLookup) || (resp_ctx.op == MapL2pUpdate)) begin
        slot_ctx[resp_id].entry <= modify_entry;
      end
    end

    if (alloc_fire) begin
      slot_ctx[alloc_id] <= alloc_ctx;
      slot_result[alloc_id] <= alloc_ring_empty ? MapRingEmpty : MapOk;
    end
  end

  // ---------------------------------------------------------------------------
  // Free ring
  // ---------------------------------------------------------------------------

  cbg_map_ring #(
      .Depth(PrefetchDepth)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ring_base(glb_cfg.ring_base),
      .ring_entries(glb_cfg.ring_entries),
      .load_valid(ring_load_valid),
      .load_head(ring_load_head),
      .load_tail(ring_load_tail),
      .head(ring_head),
      .tail(ring_tail),
      .push_commit(ring_push_commit),
      .pop_valid(ring_pop_valid),
      .pop_block(ring_pop_block),
      .pop(ring_pop),
      .empty(ring_empty),
      .fetch_valid(ring_fetch_valid),
      .fetch_ready(ring_fetch_ready),
      .fetch_addr(ring_fetch_addr),
      .fill_valid(ring_fill_valid),
      .fill_line(resp_q.rdata)
  );

  logic unused_inputs;
  assign unused_inputs = ^{glb_cfg, rsp_gnt, issue_gnt, resp_q.error, resp_l2p, resp_blk, issue_ctx,
                          issue_addr[5:0], resp_ctx};

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) mc_req_valid && !mc_req_ready |=> mc_req_valid
                   && $stable(
      mc_req
  ))
  else $error("cache request changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("response changed before it was taken");

  // Answers arrive only for requests in flight
  assert property (@(posedge clk) disable iff (!rst_n) resp_for_slot && !(resp_q.op == McWrite) |-> slot_state[
      resp_id] == SlotReadWait)
  else $error("read answer for a slot that did not read");
  assert property (@(posedge clk) disable iff (!rst_n) resp_for_slot && (resp_q.op == McWrite) |-> slot_state[
      resp_id] == SlotWriteWait)
  else $error("write answer for a slot that did not write");

  // A slot waits only on busy slots, and a line has one writer past its read
  for (genvar slot = 0; slot < OpSlots; slot++) begin : g_slot_checks
    assert property (@(posedge clk) disable iff (!rst_n) (slot_deps[slot] & free_vec) == '0)
    else $error("slot waits on a free slot");
    for (genvar other = 0; other < OpSlots; other++) begin : g_pairs
      if (other != slot) begin : g_other
        assert property (@(posedge clk) disable iff (!rst_n) !((slot_state[slot] == SlotReadWait ||
                                                                slot_state[slot] == SlotWrite) &&
                                                               (slot_state[other] == SlotReadWait ||
                                                                slot_state[other] == SlotWrite) &&
                                                               slot_ctx[slot].writer &&
                                                               !slot_ctx[slot].push &&
                                                               !slot_ctx[other].push &&
                                                               slot_ctx[slot].addr[DramAddrW-1:6] ==
                                                               slot_ctx[other].addr[DramAddrW-1:6]))
        else $error("two operations inside one line's read-modify-write");
      end
    end
  end
`endif

endmodule
