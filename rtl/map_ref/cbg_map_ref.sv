// L2P tables, block table with reference counts, and the free-block ring, all
// as read-modify-writes of 64-byte lines through the metadata cache. Each
// request takes an operation slot and waits only for older slots that lock
// its line, so operations on other lines run side by side. A line lock is
// dropped when the line write is issued, because the cache keeps the accesses
// to one line in order. Allocations are answered from the ring prefetch FIFO,
// and the two sync operations pass a write-back request to the cache.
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
  typedef logic [CountW-1:0] count_t;

  // What a running slot does next
  typedef enum logic [2:0] {
    PhaseRead,
    PhaseReadWait,
    PhaseWrite,
    PhaseWriteWait,
    PhaseSync,
    PhaseSyncWait
  } phase_e;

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
    logic       sync;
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
  logic        ring_failed;
  logic        ring_retry;
  logic        ring_error_held;
  logic        ring_rewind;
  logic        ring_drop;
  logic        issue_ring;
  logic        ring_load;
  block_t      ring_next_head;
  block_t      ring_next_tail;
  logic        ring_fetch_valid;
  logic        ring_fetch_ready;
  dram_addr_t  ring_fetch_addr;
  logic        ring_fill_valid;
  logic        ring_push_commit;

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  phase_e      slot_phase       [OpSlots];
  op_ctx_t     slot_ctx         [OpSlots];
  line_t       slot_line        [OpSlots];
  map_result_e slot_result      [OpSlots];

  logic        alloc_open;
  op_id_t      alloc_id;
  logic        alloc_fire;
  logic        alloc_stall;
  logic        alloc_answered;
  map_result_e alloc_result;
  op_ctx_t     alloc_ctx;
  op_mask_t    alloc_conflicts;
  dram_addr_t  l2p_addr;
  dram_addr_t  blk_addr;

  op_mask_t    release_vec;
  op_mask_t    finish_vec;
  op_mask_t    free_vec;
  op_mask_t    run_vec;
  op_mask_t    start_vec;
  op_mask_t    locked_vec;

  op_mask_t    issue_want;
  op_id_t      issue_id;
  logic        issue_fire;
  mc_req_t     issue_req;
  logic        answer_valid;
  mc_rsp_t     answer;
  op_id_t      rsp_id;
  map_rsp_t    rsp_data;

  // An allocation waits only for a prefetch in flight, never for pushes. One
  // that finds the FIFO empty after a failed ring read answers MapError and
  // lets the prefetch retry.
  assign alloc_stall = (req.op == MapAlloc) && !ring_pop_valid && !ring_empty && !ring_failed;
  assign alloc_answered = (req.op == MapAlloc) && !ring_pop_valid;
  assign alloc_result = ring_empty ? MapRingEmpty : MapError;
  assign req_ready = alloc_open && !alloc_stall && !ring_load;
  assign alloc_fire = req_valid && req_ready;
  assign ring_pop = alloc_fire && (req.op == MapAlloc) && ring_pop_valid;
  assign ring_retry = alloc_fire && alloc_answered;

  // Request decode
  assign l2p_addr = ns_cfg[req.ns].l2p_base + DramAddrW'({req.chunk, 3'b0});

  always_comb begin
    alloc_ctx.tag = req.tag;
    alloc_ctx.op = req.op;
    alloc_ctx.domain = req.domain;
    alloc_ctx.entry = req.entry;
    alloc_ctx.block = (req.op == MapAlloc) ? ring_pop_block : req.block;
    alloc_ctx.loc = req.loc;
    alloc_ctx.sync = (req.op == MapL2pSync) || (req.op == MapSyncAll);
    alloc_ctx.writer = (req.op != MapL2pLookup) && !alloc_ctx.sync;
    alloc_ctx.push = req.op == MapPush;
    blk_addr = glb_cfg.blk_table_base + DramAddrW'({alloc_ctx.block, 4'b0});
    case (req.op)
      MapL2pLookup, MapL2pUpdate, MapL2pSync: alloc_ctx.addr = l2p_addr;
      MapSyncAll: alloc_ctx.addr = '0;
      default: alloc_ctx.addr = blk_addr;
    endcase
  end

  // Older slots on the same line, and older pushes for a push. A sync takes
  // no lock and waits for nothing, because the cache orders it per line.
  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      if (alloc_ctx.sync) begin
        alloc_conflicts[slot] = 1'b0;
      end else if (alloc_ctx.push || slot_ctx[slot].push) begin
        alloc_conflicts[slot] = locked_vec[slot] && alloc_ctx.push && slot_ctx[slot].push;
      end else begin
        alloc_conflicts[slot] = locked_vec[slot] && (alloc_ctx.writer || slot_ctx[slot].writer) &&
            (slot_ctx[slot].addr[DramAddrW-1:6] == alloc_ctx.addr[DramAddrW-1:6]);
      end
    end
  end

  cbg_op_slots #(
      .Slots(OpSlots),
      .rsp_t(map_rsp_t),
      .mc_req_t(mc_req_t),
      .mc_rsp_t(mc_rsp_t)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_open(alloc_open),
      .alloc_id(alloc_id),
      .alloc_fire(alloc_fire),
      .alloc_conflicts(alloc_conflicts),
      .alloc_lock(!alloc_ctx.sync),
      .alloc_answered(alloc_answered),
      .release_vec(release_vec),
      .finish_vec(finish_vec),
      .free_vec(free_vec),
      .run_vec(run_vec),
      .start_vec(start_vec),
      .locked_vec(locked_vec),
      .issue_first(issue_ring),
      .issue_want(issue_want),
      .issue_id(issue_id),
      .issue_req(issue_req),
      .issue_fire(issue_fire),
      .mc_req_valid(mc_req_valid),
      .mc_req_ready(mc_req_ready),
      .mc_req(mc_req),
      .mc_rsp_valid(mc_rsp_valid),
      .mc_rsp_ready(mc_rsp_ready),
      .mc_rsp(mc_rsp),
      .answer_valid(answer_valid),
      .answer(answer),
      .rsp_id(rsp_id),
      .rsp_data(rsp_data),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp(rsp)
  );

  // ---------------------------------------------------------------------------
  // Cache requests
  // ---------------------------------------------------------------------------

  phase_e     issue_phase;
  op_ctx_t    issue_ctx;
  dram_addr_t issue_addr;
  dram_addr_t push_addr;
  logic       slot_issued;

  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      issue_want[slot] = run_vec[slot] && ((slot_phase[slot] == PhaseRead) ||
          (slot_phase[slot] == PhaseWrite) || (slot_phase[slot] == PhaseSync));
    end
  end

  // Pushes are one at a time, so a push reads the line of the tail as it is now
  assign push_addr = glb_cfg.ring_base + DramAddrW'({ring_tail, 3'b0});
  assign issue_ring = ring_fetch_valid && !ring_failed;
  assign issue_ctx = slot_ctx[issue_id];
  assign issue_phase = slot_phase[issue_id];
  assign issue_addr = (issue_ctx.push && (issue_phase == PhaseRead)) ? push_addr : issue_ctx.addr;
  assign slot_issued = issue_fire && !issue_ring;
  assign ring_fetch_ready = issue_fire && !ring_failed;

  always_comb begin
    issue_req = '0;
    if (issue_ring) begin
      issue_req.id[IdRingBit] = 1'b1;
      issue_req.addr = ring_fetch_addr;
    end else begin
      issue_req.id[IdSlotLsb+:OpIdW] = issue_id;
      issue_req.id[IdWriteBit] = issue_phase == PhaseWrite;
      case (issue_phase)
        PhaseWrite: issue_req.op = McWrite;
        PhaseSync: issue_req.op = (issue_ctx.op == MapSyncAll) ? McWriteBackAll : McWriteBack;
        default: issue_req.op = McRead;
      endcase
      issue_req.addr   = {issue_addr[DramAddrW-1:6], 6'b0};
      issue_req.domain = issue_ctx.domain;
      issue_req.wdata  = slot_line[issue_id];
    end
  end

  // ---------------------------------------------------------------------------
  // Cache answers and the modify step
  // ---------------------------------------------------------------------------

  op_id_t                    answer_id;
  logic                      answer_is_ring;
  logic                      answer_for_slot;
  phase_e                    answer_phase;
  op_ctx_t                   answer_ctx;
  logic        [        2:0] answer_l2p_sel;
  logic        [        1:0] answer_blk_sel;
  logic        [L2pBits-1:0] answer_l2p;
  logic        [BlkBits-1:0] answer_blk;
  count_t                    answer_count;

  line_t                     modify_line;
  map_result_e               modify_result;
  logic                      modify_write;
  l2p_entry_t                modify_entry;
  index_loc_t                modify_loc;

  assign answer_id = answer.id[IdSlotLsb+:OpIdW];
  assign answer_is_ring = answer.id[IdRingBit];
  assign answer_for_slot = answer_valid && !answer_is_ring;
  assign answer_phase = slot_phase[answer_id];
  assign answer_ctx = slot_ctx[answer_id];
  assign answer_l2p_sel = answer_ctx.addr[5:3];
  assign answer_blk_sel = answer_ctx.addr[5:4];
  assign answer_l2p = answer.rdata[L2pBits*answer_l2p_sel+:L2pBits];
  assign answer_blk = answer.rdata[BlkBits*answer_blk_sel+:BlkBits];
  assign answer_count = answer_blk[CountW-1:0];
  assign ring_fill_valid = (answer_valid && answer_is_ring && !answer.error) || ring_drop;

  always_comb begin
    modify_line = answer.rdata;
    modify_result = MapOk;
    modify_write = 1'b1;
    modify_entry = l2p_entry_t'(answer_l2p[MapStateLsb+1:0]);
    modify_loc = answer_ctx.loc;

    case (answer_ctx.op)
      MapL2pLookup: begin
        modify_write = 1'b0;
      end

      MapL2pUpdate: begin
        modify_line[L2pBits*answer_l2p_sel+:L2pBits] = L2pBits'(answer_ctx.entry);
      end

      MapPin: begin
        if (answer_count == '0) begin
          modify_result = MapDying;
          modify_write  = 1'b0;
        end else if (answer_count == '1) begin
          modify_result = MapSaturated;
          modify_write  = 1'b0;
        end else begin
          modify_line[BlkBits*answer_blk_sel+:CountW] = answer_count + 1'b1;
        end
      end

      MapDecrement: begin
        modify_loc = loc_from_entry(answer_blk[BlkLocLsb+:BlkLocW]);
        if (answer_count == '0) begin
          modify_result = MapError;
          modify_write  = 1'b0;
        end else begin
          if (answer_count == count_t'(1)) modify_result = MapReachedZero;
          modify_line[BlkBits*answer_blk_sel+:CountW] = answer_count - 1'b1;
        end
      end

      MapSetLoc: begin
        modify_line[BlkBits*answer_blk_sel+BlkLocLsb+:BlkLocW] = loc_to_entry(answer_ctx.loc);
      end

      MapAlloc: begin
        modify_loc = '{kind: LocNone, bucket: '0, slot: '0};
        modify_line[BlkBits*answer_blk_sel+:BlkBits] = BlkBits'({
          loc_to_entry(modify_loc), answer_ctx.domain, count_t'(1)
        });
      end

      MapPush: begin
        modify_line[L2pBits*answer_l2p_sel+:L2pBits] = L2pBits'(answer_ctx.block);
      end

      default: begin
        modify_write = 1'b0;
      end
    endcase

    // A failed read changes nothing and writes nothing
    if (answer.error) begin
      modify_result = MapError;
      modify_write  = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  always_comb begin
    rsp_data = '0;
    rsp_data.tag = slot_ctx[rsp_id].tag;
    rsp_data.result = slot_result[rsp_id];
    rsp_data.entry = slot_ctx[rsp_id].entry;
    rsp_data.block = slot_ctx[rsp_id].block;
    rsp_data.loc = slot_ctx[rsp_id].loc;
  end

  // ---------------------------------------------------------------------------
  // Slot updates
  // ---------------------------------------------------------------------------

  logic read_answered;
  logic write_answered;
  logic write_issued;

  assign read_answered = answer_for_slot && (answer_phase == PhaseReadWait);
  assign write_answered = answer_for_slot && (answer_phase == PhaseWriteWait);
  assign write_issued = slot_issued && (issue_phase == PhaseWrite);

  // A push moves the tail only once its entry is written, so a failed write
  // never puts an unwritten entry on the ring
  assign ring_push_commit = write_answered && answer_ctx.push && !answer.error;

  // Locks end at the write issue, at the read answer when nothing is written,
  // or at the write answer for a push
  always_comb begin
    release_vec = '0;
    if (write_issued && !issue_ctx.push) release_vec[issue_id] = 1'b1;
    if (read_answered && !modify_write) release_vec[answer_id] = 1'b1;
    if (write_answered && answer_ctx.push) release_vec[answer_id] = 1'b1;
  end

  always_comb begin
    finish_vec = '0;
    if (read_answered && !modify_write) finish_vec[answer_id] = 1'b1;
    if (answer_for_slot && (answer_phase != PhaseReadWait)) finish_vec[answer_id] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < OpSlots; slot++) slot_phase[slot] <= PhaseRead;
    end else begin
      for (int slot = 0; slot < OpSlots; slot++) begin
        if (start_vec[slot]) slot_phase[slot] <= slot_ctx[slot].sync ? PhaseSync : PhaseRead;
      end

      if (slot_issued) begin
        case (issue_phase)
          PhaseRead: slot_phase[issue_id] <= PhaseReadWait;
          PhaseWrite: slot_phase[issue_id] <= PhaseWriteWait;
          default: slot_phase[issue_id] <= PhaseSyncWait;
        endcase
      end

      if (read_answered && modify_write) slot_phase[answer_id] <= PhaseWrite;
    end
  end

  // Slot data
  always_ff @(posedge clk) begin
    if (slot_issued && (issue_phase == PhaseRead) && issue_ctx.push) begin
      slot_ctx[issue_id].addr <= push_addr;
    end

    if (read_answered) begin
      slot_line[answer_id]   <= modify_line;
      slot_result[answer_id] <= modify_result;
      if (!answer.error) begin
        slot_ctx[answer_id].loc <= modify_loc;
        if ((answer_ctx.op == MapL2pLookup) || (answer_ctx.op == MapL2pUpdate)) begin
          slot_ctx[answer_id].entry <= modify_entry;
        end
      end
    end

    if (answer_for_slot && (answer_phase != PhaseReadWait) && answer.error) begin
      slot_result[answer_id] <= MapError;
    end

    if (alloc_fire) begin
      slot_ctx[alloc_id] <= alloc_ctx;
      slot_result[alloc_id] <= alloc_answered ? alloc_result : MapOk;
    end
  end

  // ---------------------------------------------------------------------------
  // Free ring
  // ---------------------------------------------------------------------------

  // A failed prefetch read reloads the ring with its own head and tail, which
  // empties the FIFO and points the prefetch back at the head. The reload
  // waits for a cycle without a push commit, which a load would lose, and the
  // failed answer reaches the ring a cycle later, where the load makes it
  // drop the line. No prefetch is issued until an allocation has answered
  // MapError for the failure.
  assign ring_rewind = (ring_error_held || (answer_valid && answer_is_ring && answer.error)) &&
      !ring_push_commit;
  assign ring_load = ring_load_valid || ring_rewind;
  assign ring_next_head = ring_load_valid ? ring_load_head : ring_head;
  assign ring_next_tail = ring_load_valid ? ring_load_tail : ring_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_error_held <= 1'b0;
      ring_drop <= 1'b0;
      ring_failed <= 1'b0;
    end else begin
      ring_error_held <= (ring_error_held || (answer_valid && answer_is_ring && answer.error)) &&
          !ring_rewind;
      ring_drop <= ring_rewind;
      if (ring_load_valid) ring_failed <= 1'b0;
      else if (ring_rewind) ring_failed <= 1'b1;
      else if (ring_retry) ring_failed <= 1'b0;
    end
  end

  cbg_map_ring #(
      .Depth(PrefetchDepth)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ring_base(glb_cfg.ring_base),
      .ring_entries(glb_cfg.ring_entries),
      .load_valid(ring_load),
      .load_head(ring_next_head),
      .load_tail(ring_next_tail),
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
      .fill_line(answer.rdata)
  );

  logic unused_inputs;
  assign unused_inputs = ^{glb_cfg, free_vec, answer_l2p, answer_blk, issue_ctx, issue_addr[5:0],
                           answer_ctx};

`ifndef SYNTHESIS
  // Answers arrive only for requests in flight, and match them
  assert property (@(posedge clk) disable iff (!rst_n) answer_for_slot |-> run_vec[answer_id] &&
                   (answer_phase == PhaseReadWait || answer_phase == PhaseWriteWait ||
                    answer_phase == PhaseSyncWait))
  else $error("cache answer for a slot that has no request out");
  assert property (@(posedge clk) disable iff (!rst_n) answer_for_slot |-> (answer.op == McRead) ==
                   (answer_phase == PhaseReadWait))
  else $error("cache answer does not match the slot's request");

  // The dropped fill of a failed prefetch meets no other ring answer
  assert property (@(posedge clk) disable iff (!rst_n) ring_drop |-> !(answer_valid && answer_is_ring))
  else $error("ring answer while a failed one is dropped");

  // A sync never holds a lock
  for (genvar slot = 0; slot < OpSlots; slot++) begin : g_slot_checks
    assert property (@(posedge clk) disable iff (!rst_n) slot_ctx[slot].sync && !free_vec[slot] |->
                     !locked_vec[slot])
    else $error("sync holds a line lock");
  end

  // A line has one writer past its read
  for (genvar slot = 0; slot < OpSlots; slot++) begin : g_line_checks
    for (genvar other = 0; other < OpSlots; other++) begin : g_pairs
      if (other != slot) begin : g_other
        assert property (@(posedge clk) disable iff (!rst_n) !(run_vec[slot] && run_vec[other] &&
                                                               (slot_phase[slot] == PhaseReadWait ||
                                                                slot_phase[slot] == PhaseWrite) &&
                                                               (slot_phase[other] == PhaseReadWait ||
                                                                slot_phase[other] == PhaseWrite) &&
                                                               slot_ctx[slot].writer &&
                                                               !slot_ctx[slot].push &&
                                                               !slot_ctx[other].push &&
                                                               !slot_ctx[other].sync &&
                                                               slot_ctx[slot].addr[DramAddrW-1:6] ==
                                                               slot_ctx[other].addr[DramAddrW-1:6]))
        else $error("two operations inside one line's read-modify-write");
      end
    end
  end
`endif

endmodule
