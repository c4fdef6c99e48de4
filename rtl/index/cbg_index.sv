// Fingerprint index over two-choice buckets of four entries in card DRAM.
// Every request takes one of OpSlots operation slots and waits only for older
// slots that lock one of its buckets, then reads its lines through the
// metadata cache. A single decide stage resolves one slot per cycle against
// its lines and the on-chip overflow store, so overflow slots are never
// handed out twice. A bucket lock is dropped when the line write is issued,
// because the cache keeps the accesses to one line in order, and a failed
// line access answers IdxError and leaves the overflow store as it was.
module cbg_index
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type idx_req_t = cbg_pkg::idx_req_t,
    parameter type idx_rsp_t = cbg_pkg::idx_rsp_t,
    parameter type mc_req_t = cbg_pkg::mc_req_t,
    parameter type mc_rsp_t = cbg_pkg::mc_rsp_t,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t
) (
    input logic clk,
    input logic rst_n,
    input glb_cfg_t glb_cfg,
    input logic tbl_wr_valid,
    input tbl_wr_t tbl_wr,
    input logic req_valid,
    output logic req_ready,
    input idx_req_t req,
    output logic rsp_valid,
    input logic rsp_ready,
    output idx_rsp_t rsp,
    output logic mc_req_valid,
    input logic mc_req_ready,
    output mc_req_t mc_req,
    input logic mc_rsp_valid,
    output logic mc_rsp_ready,
    input mc_rsp_t mc_rsp,
    output event_t events
);

  localparam int unsigned OpSlots = 8;
  localparam int unsigned OpIdW = $clog2(OpSlots);
  localparam int unsigned LinesPerOp = 8;
  localparam int unsigned LineSelW = $clog2(LinesPerOp);
  localparam int unsigned OverflowSlots = Cfg.OverflowEntries;
  localparam int unsigned OverflowIdW = $clog2(OverflowSlots);
  localparam int unsigned BucketW = 30;
  localparam int unsigned EntryW = 1 + DomW + BlockW + DigestW;
  localparam int unsigned LoadCountW = OverflowIdW + 1;

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [OpIdW-1:0] op_id_t;
  typedef logic [OpSlots-1:0] op_mask_t;
  typedef logic [LinesPerOp-1:0] line_mask_t;
  typedef logic [LineSelW-1:0] line_sel_t;
  typedef logic [OverflowIdW-1:0] overflow_id_t;
  typedef logic [OverflowSlots-1:0] overflow_mask_t;

  // One entry line, valid in bit 300 down to the digest in bits 255:0
  typedef struct packed {
    logic    valid;
    dom_t    domain;
    block_t  block;
    digest_t digest;
  } entry_t;

  // What a running slot does next
  typedef enum logic [1:0] {
    SlotRead,
    SlotDecide,
    SlotWrite,
    SlotWriteWait
  } slot_state_e;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadDrain,
    LoadIssue,
    LoadWait
  } load_state_e;

  typedef struct packed {
    tag_t       tag;
    idx_op_e    op;
    dom_t       domain;
    digest_t    digest;
    block_t     block;
    index_loc_t loc;
    bucket_t    bucket0;
    bucket_t    bucket1;
    logic       keyed;
    logic       writer;
  } op_ctx_t;

  // Cache ids: bit 7 marks a reload read, then slot, write flag and line
  localparam int unsigned IdReloadBit = 7;
  localparam int unsigned IdSlotLsb = 4;
  localparam int unsigned IdWriteBit = 3;

  function automatic logic [3:0] popcount4(input logic [3:0] bits);
    return 4'(bits[0]) + 4'(bits[1]) + 4'(bits[2]) + 4'(bits[3]);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration decode
  // ---------------------------------------------------------------------------

  bucket_t    bucket_mask;
  dram_addr_t overflow_base;

  always_comb begin
    if (glb_cfg.index_log2_buckets >= 5'(BucketW)) begin
      bucket_mask = '1;
    end else begin
      bucket_mask = bucket_t'((32'd1 << glb_cfg.index_log2_buckets) - 32'd1);
    end
  end

  assign overflow_base = glb_cfg.index_base + (dram_addr_t'(1) << (glb_cfg.index_log2_buckets + 5'd8));

  function automatic dram_addr_t bucket_addr(input dram_addr_t base, input bucket_t bucket,
                                             input logic [1:0] entry);
    return base + DramAddrW'({bucket, entry, 6'b0});
  endfunction

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  slot_state_e slot_state      [OpSlots];
  op_ctx_t     slot_ctx        [OpSlots];
  line_mask_t  slot_issue      [OpSlots];
  line_mask_t  slot_pending    [OpSlots];
  line_mask_t  slot_line_valid [OpSlots];
  logic        slot_failed     [OpSlots];
  logic        slot_match      [OpSlots];
  line_sel_t   slot_match_line [OpSlots];
  block_t      slot_match_block[OpSlots];
  idx_result_e slot_result     [OpSlots];
  logic        slot_write_valid[OpSlots];
  logic        slot_old_valid  [OpSlots];
  block_t      slot_old_block  [OpSlots];

  logic        loading;
  logic        alloc_open;
  op_id_t      alloc_id;
  logic        alloc_fire;
  op_ctx_t     alloc_ctx;
  op_mask_t    alloc_conflicts;
  line_mask_t  alloc_lines;
  op_mask_t    release_vec;
  op_mask_t    finish_vec;
  op_mask_t    free_vec;
  op_mask_t    run_vec;
  op_mask_t    start_vec;
  op_mask_t    locked_vec;
  op_id_t      rsp_id;
  idx_rsp_t    rsp_data;

  assign req_ready  = alloc_open && !loading;
  assign alloc_fire = req_valid && req_ready;

  // Request decode
  always_comb begin
    alloc_ctx.tag    = req.tag;
    alloc_ctx.op     = req.op;
    alloc_ctx.domain = req.domain;
    alloc_ctx.digest = req.digest;
    alloc_ctx.block  = req.block;
    alloc_ctx.loc    = req.loc;
    alloc_ctx.writer = (req.op == IdxUpsert) || (req.op == IdxDelete);
    if ((req.op == IdxLookup) || (req.op == IdxUpsert)) begin
      alloc_ctx.bucket0 = req.digest[BucketW-1:0] & bucket_mask;
      alloc_ctx.bucket1 = req.digest[32+BucketW-1:32] & bucket_mask;
      alloc_ctx.keyed   = 1'b1;
      alloc_lines       = '1;
    end else begin
      alloc_ctx.bucket0 = req.loc.bucket;
      alloc_ctx.bucket1 = req.loc.bucket;
      alloc_ctx.keyed   = req.loc.kind == LocBucket;
      alloc_lines       = (req.loc.kind == LocBucket) ? line_mask_t'(1) : '0;
    end
  end

  // Older slots that hold one of the new buckets
  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      alloc_conflicts[slot] = locked_vec[slot] && slot_ctx[slot].keyed && alloc_ctx.keyed &&
          (slot_ctx[slot].writer || alloc_ctx.writer) &&
          ((slot_ctx[slot].bucket0 == alloc_ctx.bucket0) ||
           (slot_ctx[slot].bucket0 == alloc_ctx.bucket1) ||
           (slot_ctx[slot].bucket1 == alloc_ctx.bucket0) ||
           (slot_ctx[slot].bucket1 == alloc_ctx.bucket1));
    end
  end

  // ---------------------------------------------------------------------------
  // Cache requests
  // ---------------------------------------------------------------------------

  op_mask_t     issue_want;
  op_id_t       issue_id;
  line_sel_t    issue_line;
  logic         issue_fire;
  mc_req_t      issue_req;
  logic         load_issue;
  overflow_id_t load_index;
  op_ctx_t      issue_ctx;
  logic         issue_is_write;

  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      issue_want[slot] = run_vec[slot] && (((slot_state[slot] == SlotRead) &&
          (slot_issue[slot] != '0)) || (slot_state[slot] == SlotWrite));
    end
  end

  always_comb begin
    issue_line = '0;
    for (int line = LinesPerOp - 1; line >= 0; line--) begin
      if (slot_issue[issue_id][line]) issue_line = line_sel_t'(line);
    end
  end

  assign issue_ctx = slot_ctx[issue_id];
  assign issue_is_write = slot_state[issue_id] == SlotWrite;

  // Request build
  always_comb begin
    issue_req = '0;
    if (load_issue) begin
      issue_req.id[IdReloadBit] = 1'b1;
      issue_req.id[OverflowIdW-1:0] = load_index;
      issue_req.addr = overflow_base + DramAddrW'({load_index, 6'b0});
    end else begin
      issue_req.id[IdSlotLsb+:OpIdW] = issue_id;
      issue_req.id[IdWriteBit] = issue_is_write;
      issue_req.id[LineSelW-1:0] = issue_line;
      issue_req.domain = issue_ctx.domain;
      issue_req.op = issue_is_write ? McWrite : McRead;
      if (issue_is_write || (issue_ctx.op == IdxReadLoc) || (issue_ctx.op == IdxDelete)) begin
        if (issue_ctx.loc.kind == LocOverflow) begin
          issue_req.addr = overflow_base + DramAddrW'({issue_ctx.loc.slot, 6'b0});
        end else begin
          issue_req.addr =
              bucket_addr(glb_cfg.index_base, issue_ctx.loc.bucket, issue_ctx.loc.slot[1:0]);
        end
      end else begin
        issue_req.addr = bucket_addr(glb_cfg.index_base, issue_line[2] ? issue_ctx.bucket1 :
                                     issue_ctx.bucket0, issue_line[1:0]);
      end
      issue_req.wdata = line_t'({
        slot_write_valid[issue_id], issue_ctx.domain, issue_ctx.block, issue_ctx.digest
      });
    end
  end

  // ---------------------------------------------------------------------------
  // Cache responses
  // ---------------------------------------------------------------------------

  logic      resp_valid_q;
  mc_rsp_t   resp_q;
  op_id_t    resp_id;
  line_sel_t resp_line;
  entry_t    resp_entry;
  op_ctx_t   resp_ctx;
  logic      resp_is_reload;
  logic      resp_is_write;
  logic      resp_for_slot;
  logic      resp_matches;

  assign resp_id = resp_q.id[IdSlotLsb+:OpIdW];
  assign resp_line = resp_q.id[LineSelW-1:0];
  assign resp_entry = entry_t'(resp_q.rdata[EntryW-1:0]);
  assign resp_ctx = slot_ctx[resp_id];
  assign resp_is_reload = resp_q.id[IdReloadBit];
  assign resp_is_write = resp_q.op == McWrite;
  assign resp_for_slot = resp_valid_q && !resp_is_reload;
  assign resp_matches = resp_entry.valid && (resp_entry.domain == resp_ctx.domain) &&
      (resp_entry.digest == resp_ctx.digest);

  cbg_op_slots #(
      .Slots(OpSlots),
      .rsp_t(idx_rsp_t),
      .mc_req_t(mc_req_t),
      .mc_rsp_t(mc_rsp_t)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_open(alloc_open),
      .alloc_id(alloc_id),
      .alloc_fire(alloc_fire),
      .alloc_conflicts(alloc_conflicts),
      .alloc_lock(alloc_ctx.keyed),
      .alloc_answered(1'b0),
      .release_vec(release_vec),
      .finish_vec(finish_vec),
      .free_vec(free_vec),
      .run_vec(run_vec),
      .start_vec(start_vec),
      .locked_vec(locked_vec),
      .issue_first(load_issue),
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
      .answer_valid(resp_valid_q),
      .answer(resp_q),
      .rsp_id(rsp_id),
      .rsp_data(rsp_data),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp(rsp)
  );

  // ---------------------------------------------------------------------------
  // Overflow store
  // ---------------------------------------------------------------------------

  // Packed arrays keep the store in flops, which every entry's compare needs
  logic           [OverflowSlots-1:0] overflow_valid;
  dom_t           [OverflowSlots-1:0] overflow_domain;
  block_t         [OverflowSlots-1:0] overflow_block;
  digest_t        [OverflowSlots-1:0] overflow_digest;

  logic                               overflow_we;
  overflow_id_t                       overflow_index;
  entry_t                             overflow_entry;
  overflow_mask_t                     overflow_hits;
  overflow_mask_t                     overflow_free;
  logic                               overflow_hit;
  overflow_id_t                       overflow_hit_index;
  logic                               overflow_has_free;
  overflow_id_t                       overflow_free_index;
  logic                               store_we;
  overflow_id_t                       store_index;
  entry_t                             store_entry;
  logic                               reload_we;
  logic                               restore_we;
  overflow_id_t                       restore_slot;
  entry_t                             restore_entry;

  // A failed mirror write puts back the entry that its decision replaced,
  // unless a later decision has changed the slot again. The decide stage is
  // held for that cycle, and the reload runs only while no slot is busy, so
  // the three writers never meet.
  assign restore_we = resp_for_slot && resp_is_write && resp_q.error &&
      (resp_ctx.loc.kind == LocOverflow) &&
      (overflow_valid[restore_slot] == slot_write_valid[resp_id]);
  assign restore_slot = resp_ctx.loc.slot[OverflowIdW-1:0];
  assign restore_entry = entry_t'({
    slot_old_valid[resp_id], resp_ctx.domain, slot_old_block[resp_id], resp_ctx.digest
  });

  // A failed reload read leaves its overflow slot empty
  always_comb begin
    store_we = overflow_we || reload_we || restore_we;
    store_index = overflow_index;
    store_entry = overflow_entry;
    if (reload_we) begin
      store_index = overflow_id_t'(resp_q.id);
      store_entry = resp_q.error ? '0 : entry_t'(resp_q.rdata[EntryW-1:0]);
    end else if (restore_we) begin
      store_index = restore_slot;
      store_entry = restore_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < OverflowSlots; entry++) overflow_valid[entry] <= 1'b0;
    end else if (store_we) begin
      overflow_valid[store_index] <= store_entry.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (store_we) begin
      overflow_domain[store_index] <= store_entry.domain;
      overflow_block[store_index]  <= store_entry.block;
      overflow_digest[store_index] <= store_entry.digest;
    end
  end

  // ---------------------------------------------------------------------------
  // Decide stage
  // ---------------------------------------------------------------------------

  op_mask_t           decide_want;
  logic               decide_valid;
  op_mask_t           decide_gnt;
  op_id_t             decide_id;
  op_ctx_t            decide_ctx;
  line_mask_t         decide_lines;
  logic         [3:0] decide_load0;
  logic         [3:0] decide_load1;
  logic               decide_use1;
  logic         [3:0] decide_free_entries;
  logic               decide_bucket_free;
  logic         [1:0] decide_free_entry;
  overflow_id_t       decide_loc_slot;

  logic               decide_write;
  idx_result_e        decide_result;
  block_t             decide_block;
  index_loc_t         decide_loc;
  dom_t               decide_domain;
  digest_t            decide_digest;
  logic               decide_write_valid;
  logic               decide_table_full;

  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      decide_want[slot] = run_vec[slot] && (slot_state[slot] == SlotDecide) && !restore_we;
    end
  end

  cbg_rr_arb #(
      .Requesters(OpSlots)
  ) u_decide_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(decide_want),
      .hold(1'b0),
      .accept(1'b1),
      .gnt_valid(decide_valid),
      .gnt(decide_gnt),
      .gnt_index(decide_id)
  );

  assign decide_ctx = slot_ctx[decide_id];
  assign decide_lines = slot_line_valid[decide_id];
  assign decide_loc_slot = decide_ctx.loc.slot[OverflowIdW-1:0];

  // Overflow compare
  always_comb begin
    overflow_hit = 1'b0;
    overflow_hit_index = '0;
    overflow_has_free = 1'b0;
    overflow_free_index = '0;
    for (int entry = 0; entry < OverflowSlots; entry++) begin
      overflow_hits[entry] = overflow_valid[entry] && (overflow_domain[entry] == decide_ctx.domain)
          && (overflow_digest[entry] == decide_ctx.digest);
      overflow_free[entry] = !overflow_valid[entry];
    end
    for (int entry = OverflowSlots - 1; entry >= 0; entry--) begin
      if (overflow_hits[entry]) begin
        overflow_hit = 1'b1;
        overflow_hit_index = overflow_id_t'(entry);
      end
      if (overflow_free[entry]) begin
        overflow_has_free   = 1'b1;
        overflow_free_index = overflow_id_t'(entry);
      end
    end
  end

  // Bucket choice
  always_comb begin
    decide_load0 = popcount4(decide_lines[3:0]);
    decide_load1 = popcount4(decide_lines[7:4]);
    decide_use1 = decide_load1 < decide_load0;
    decide_free_entries = decide_use1 ? ~decide_lines[7:4] : ~decide_lines[3:0];
    decide_bucket_free = decide_free_entries != '0;
    decide_free_entry = 2'd0;
    for (int entry = 3; entry >= 0; entry--) begin
      if (decide_free_entries[entry]) decide_free_entry = 2'(entry);
    end
  end

  always_comb begin
    decide_write = 1'b0;
    decide_result = IdxMiss;
    decide_block = decide_ctx.block;
    decide_loc = decide_ctx.loc;
    decide_domain = decide_ctx.domain;
    decide_digest = decide_ctx.digest;
    decide_write_valid = 1'b1;
    decide_table_full = 1'b0;
    overflow_we = 1'b0;
    overflow_index = '0;
    overflow_entry = entry_t'({1'b1, decide_ctx.domain, decide_ctx.block, decide_ctx.digest});

    case (decide_ctx.op)
      IdxLookup: begin
        if (slot_match[decide_id]) begin
          decide_result = IdxHit;
          decide_block = slot_match_block[decide_id];
          decide_loc = '{
              kind: LocBucket,
              bucket: slot_match_line[decide_id][2] ? decide_ctx.bucket1 : decide_ctx.bucket0,
              slot: 6'(slot_match_line[decide_id][1:0])
          };
        end else if (overflow_hit) begin
          decide_result = IdxHit;
          decide_block = overflow_block[overflow_hit_index];
          decide_loc = '{kind: LocOverflow, bucket: '0, slot: 6'(overflow_hit_index)};
        end
      end

      IdxUpsert: begin
        decide_result = IdxDone;
        decide_write  = 1'b1;
        if (slot_match[decide_id]) begin
          decide_loc = '{
              kind: LocBucket,
              bucket: slot_match_line[decide_id][2] ? decide_ctx.bucket1 : decide_ctx.bucket0,
              slot: 6'(slot_match_line[decide_id][1:0])
          };
        end else if (overflow_hit) begin
          overflow_we = 1'b1;
          overflow_index = overflow_hit_index;
          decide_loc = '{kind: LocOverflow, bucket: '0, slot: 6'(overflow_hit_index)};
        end else if (decide_bucket_free) begin
          decide_loc = '{
              kind: LocBucket,
              bucket: decide_use1 ? decide_ctx.bucket1 : decide_ctx.bucket0,
              slot: 6'(decide_free_entry)
          };
        end else if (overflow_has_free) begin
          overflow_we = 1'b1;
          overflow_index = overflow_free_index;
          decide_loc = '{kind: LocOverflow, bucket: '0, slot: 6'(overflow_free_index)};
        end else begin
          decide_result = IdxNotIndexed;
          decide_write = 1'b0;
          decide_loc = '{kind: LocNone, bucket: '0, slot: '0};
          decide_table_full = 1'b1;
        end
      end

      IdxReadLoc: begin
        if (decide_ctx.loc.kind == LocBucket) begin
          if (decide_lines[0]) begin
            decide_result = IdxDone;
            decide_block  = slot_match_block[decide_id];
          end
        end else if (decide_ctx.loc.kind == LocOverflow) begin
          if (overflow_valid[decide_loc_slot]) begin
            decide_result = IdxDone;
            decide_block  = overflow_block[decide_loc_slot];
            decide_domain = overflow_domain[decide_loc_slot];
            decide_digest = overflow_digest[decide_loc_slot];
          end
        end
      end

      default: begin
        // Delete clears the entry only while it still names the block
        decide_write_valid = 1'b0;
        if (decide_ctx.loc.kind == LocBucket) begin
          if (decide_lines[0] && (slot_match_block[decide_id] == decide_ctx.block)) begin
            decide_result = IdxDone;
            decide_write  = 1'b1;
          end
        end else if (decide_ctx.loc.kind == LocOverflow) begin
          if (overflow_valid[decide_loc_slot] &&
              (overflow_block[decide_loc_slot] == decide_ctx.block)) begin
            decide_result = IdxDone;
            decide_write = 1'b1;
            decide_domain = overflow_domain[decide_loc_slot];
            decide_digest = overflow_digest[decide_loc_slot];
            overflow_we = 1'b1;
            overflow_index = decide_loc_slot;
            overflow_entry.valid = 1'b0;
          end
        end
      end
    endcase

    // A failed line read decides nothing
    if (slot_failed[decide_id]) begin
      decide_result = IdxError;
      decide_write = 1'b0;
      decide_block = decide_ctx.block;
      decide_loc = decide_ctx.loc;
      decide_domain = decide_ctx.domain;
      decide_digest = decide_ctx.digest;
      decide_table_full = 1'b0;
      overflow_we = 1'b0;
    end

    if (!decide_valid) begin
      overflow_we = 1'b0;
      decide_table_full = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow reload
  // ---------------------------------------------------------------------------

  load_state_e                  load_state;
  logic                         enable_q;
  logic        [LoadCountW-1:0] load_issued;
  logic        [LoadCountW-1:0] load_answered;

  assign loading = load_state != LoadIdle;
  assign load_issue = load_state == LoadIssue;
  assign load_index = overflow_id_t'(load_issued);
  assign reload_we = resp_valid_q && resp_is_reload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state <= LoadIdle;
      enable_q <= 1'b0;
      load_issued <= '0;
      load_answered <= '0;
    end else begin
      enable_q <= glb_cfg.enable;
      case (load_state)
        LoadIdle: begin
          if (glb_cfg.enable && !enable_q) load_state <= LoadDrain;
        end
        LoadDrain: begin
          if ((free_vec == '1) && !rsp_valid) begin
            load_state <= LoadIssue;
            load_issued <= '0;
            load_answered <= '0;
          end
        end
        LoadIssue: begin
          if (issue_fire) begin
            load_issued <= load_issued + 1'b1;
            if (32'(load_issued) == OverflowSlots - 1) load_state <= LoadWait;
          end
        end
        default: begin
          if (32'(load_answered) == OverflowSlots) load_state <= LoadIdle;
        end
      endcase
      if (reload_we) load_answered <= load_answered + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  always_comb begin
    rsp_data = '0;
    rsp_data.tag = slot_ctx[rsp_id].tag;
    rsp_data.result = slot_result[rsp_id];
    rsp_data.loc = slot_ctx[rsp_id].loc;
    if ((slot_result[rsp_id] != IdxMiss) && (slot_result[rsp_id] != IdxError)) begin
      rsp_data.domain = slot_ctx[rsp_id].domain;
      rsp_data.digest = slot_ctx[rsp_id].digest;
      rsp_data.block  = slot_ctx[rsp_id].block;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot updates
  // ---------------------------------------------------------------------------

  logic write_issued;
  logic write_answered;

  assign write_issued   = issue_fire && !load_issue && issue_is_write;
  assign write_answered = resp_for_slot && resp_is_write;

  // Locks end at the write issue, or at the decision when nothing is written.
  // An overflow write keeps its lock until its answer, so that a failed one
  // is put back before another operation on the key decides.
  always_comb begin
    release_vec = '0;
    if (write_issued && (issue_ctx.loc.kind != LocOverflow)) release_vec[issue_id] = 1'b1;
    if (write_answered && (resp_ctx.loc.kind == LocOverflow)) release_vec[resp_id] = 1'b1;
    if (decide_valid && !decide_write) release_vec[decide_id] = 1'b1;
  end

  always_comb begin
    finish_vec = '0;
    if (write_answered) finish_vec[resp_id] = 1'b1;
    if (decide_valid && !decide_write) finish_vec[decide_id] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < OpSlots; slot++) begin
        slot_state[slot]   <= SlotRead;
        slot_issue[slot]   <= '0;
        slot_pending[slot] <= '0;
        slot_failed[slot]  <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < OpSlots; slot++) begin
        if (start_vec[slot]) slot_state[slot] <= (slot_issue[slot] != '0) ? SlotRead : SlotDecide;
        if (run_vec[slot] && (slot_state[slot] == SlotRead) && (slot_issue[slot] == '0) &&
            (slot_pending[slot] == '0)) begin
          slot_state[slot] <= SlotDecide;
        end
      end

      // Issue
      if (issue_fire && !load_issue) begin
        if (issue_is_write) begin
          slot_state[issue_id] <= SlotWriteWait;
        end else begin
          slot_issue[issue_id][issue_line]   <= 1'b0;
          slot_pending[issue_id][issue_line] <= 1'b1;
        end
      end

      // Answers
      if (resp_for_slot && !resp_is_write) begin
        slot_pending[resp_id][resp_line] <= 1'b0;
        if (resp_q.error) slot_failed[resp_id] <= 1'b1;
      end

      // Decision
      if (decide_valid && decide_write) slot_state[decide_id] <= SlotWrite;

      // New operation
      if (alloc_fire) begin
        slot_issue[alloc_id]   <= alloc_lines;
        slot_pending[alloc_id] <= '0;
        slot_failed[alloc_id]  <= 1'b0;
      end
    end
  end

  // Slot data
  always_ff @(posedge clk) begin
    if (resp_for_slot && !resp_is_write) begin
      slot_line_valid[resp_id][resp_line] <= resp_entry.valid;
      if ((resp_ctx.op == IdxReadLoc) || (resp_ctx.op == IdxDelete)) begin
        slot_match_block[resp_id] <= resp_entry.block;
        slot_ctx[resp_id].domain  <= resp_entry.domain;
        slot_ctx[resp_id].digest  <= resp_entry.digest;
      end else if (resp_matches && !slot_match[resp_id]) begin
        slot_match[resp_id] <= 1'b1;
        slot_match_line[resp_id] <= resp_line;
        slot_match_block[resp_id] <= resp_entry.block;
      end
    end

    if (write_answered && resp_q.error) slot_result[resp_id] <= IdxError;

    if (decide_valid) begin
      slot_result[decide_id] <= decide_result;
      slot_write_valid[decide_id] <= decide_write_valid;
      slot_old_valid[decide_id] <= overflow_valid[overflow_index];
      slot_old_block[decide_id] <= overflow_block[overflow_index];
      slot_ctx[decide_id].block <= decide_block;
      slot_ctx[decide_id].loc <= decide_loc;
      slot_ctx[decide_id].domain <= decide_domain;
      slot_ctx[decide_id].digest <= decide_digest;
    end

    if (alloc_fire) begin
      slot_ctx[alloc_id] <= alloc_ctx;
      slot_match[alloc_id] <= 1'b0;
      slot_line_valid[alloc_id] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events.table_full <= decide_table_full;
    end
  end

  // Firmware restore of the overflow store through table writes is reserved
  logic unused_inputs;
  assign unused_inputs = ^{tbl_wr_valid, tbl_wr, decide_gnt, locked_vec, restore_entry.valid,
                           resp_q.rdata[LineW-1:EntryW], glb_cfg, issue_ctx, resp_ctx, decide_ctx};

`ifndef SYNTHESIS
  // Answers arrive only for requests in flight
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_q && !resp_is_reload
                   && !resp_is_write |-> slot_pending[resp_id][resp_line])
  else $error("read answer for a line that was not read");
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_q && !resp_is_reload
                   && resp_is_write |-> run_vec[resp_id] && slot_state[resp_id] == SlotWriteWait)
  else $error("write answer for a slot that did not write");
  assert property (@(posedge clk) disable iff (!rst_n) reload_we |-> load_state != LoadIdle)
  else $error("reload answer outside a reload");

  // No request while the overflow store reloads
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> !req_ready)
  else $error("request accepted during the overflow reload");

  // Overflow store writes are exclusive
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {overflow_we, reload_we, restore_we}
  ))
  else $error("two writers of the overflow store in one cycle");

  // A failed read leaves the overflow store alone
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid && slot_failed[decide_id] |->
                   !overflow_we && decide_result == IdxError)
  else $error("operation decided on a failed line read");
`endif

endmodule
