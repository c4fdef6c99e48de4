// Fingerprint index over two-choice buckets of four entries in card DRAM.
// Every request takes one of OpSlots operation slots and waits only for older
// slots that lock one of its buckets, then reads its lines through the
// metadata cache. A single decide stage resolves one slot per cycle against
// its lines and the on-chip overflow store, so overflow slots are never
// handed out twice. A bucket lock is dropped when the line write is issued,
// because the cache keeps the accesses to one line in order.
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

  typedef enum logic [2:0] {
    SlotFree,
    SlotWait,
    SlotRead,
    SlotDecide,
    SlotWrite,
    SlotWriteWait,
    SlotRespond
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
  op_mask_t    slot_deps       [OpSlots];
  logic        slot_locked     [OpSlots];
  line_mask_t  slot_issue      [OpSlots];
  line_mask_t  slot_pending    [OpSlots];
  line_mask_t  slot_line_valid [OpSlots];
  logic        slot_match      [OpSlots];
  line_sel_t   slot_match_line [OpSlots];
  block_t      slot_match_block[OpSlots];
  idx_result_e slot_result     [OpSlots];
  logic        slot_write_valid[OpSlots];

  logic        loading;
  op_mask_t    free_vec;
  op_mask_t    busy_vec;
  op_id_t      alloc_id;
  logic        alloc_fire;
  op_ctx_t     alloc_ctx;
  op_mask_t    alloc_conflicts;
  line_mask_t  alloc_lines;
  op_mask_t    release_vec;

  always_comb begin
    free_vec = '0;
    busy_vec = '0;
    alloc_id = '0;
    for (int slot = OpSlots - 1; slot >= 0; slot--) begin
      free_vec[slot] = slot_state[slot] == SlotFree;
      busy_vec[slot] = slot_state[slot] != SlotFree;
      if (slot_state[slot] == SlotFree) alloc_id = op_id_t'(slot);
    end
  end

  assign req_ready  = (free_vec != '0) && !loading;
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
      alloc_conflicts[slot] = slot_locked[slot] && slot_ctx[slot].keyed && alloc_ctx.keyed &&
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
  logic         issue_gnt_valid;
  op_mask_t     issue_gnt;
  op_id_t       issue_id;
  line_sel_t    issue_line;
  logic         issue_valid;
  logic         issue_ready;
  logic         issue_fire;
  mc_req_t      issue_req;
  logic         load_issue;
  overflow_id_t load_index;
  op_ctx_t      issue_ctx;
  logic         issue_is_write;

  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      issue_want[slot] = ((slot_state[slot] == SlotRead) && (slot_issue[slot] != '0)) ||
          (slot_state[slot] == SlotWrite);
    end
  end

  cbg_rr_arb #(
      .Requesters(OpSlots)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(issue_want),
      .hold(1'b0),
      .accept(issue_fire && !load_issue),
      .gnt_valid(issue_gnt_valid),
      .gnt(issue_gnt),
      .gnt_index(issue_id)
  );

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

  assign issue_valid = load_issue || issue_gnt_valid;
  assign issue_fire  = issue_valid && issue_ready;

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
  logic      resp_matches;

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
  assign resp_line = resp_q.id[LineSelW-1:0];
  assign resp_entry = entry_t'(resp_q.rdata[EntryW-1:0]);
  assign resp_ctx = slot_ctx[resp_id];
  assign resp_is_reload = resp_q.id[IdReloadBit];
  assign resp_is_write = resp_q.op == McWrite;
  assign resp_matches = resp_entry.valid && (resp_entry.domain == resp_ctx.domain) &&
      (resp_entry.digest == resp_ctx.digest);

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

  // The reload and the decide stage never write in the same cycle
  assign store_we = overflow_we || reload_we;
  assign store_index = reload_we ? overflow_id_t'(resp_q.id) : overflow_index;
  assign store_entry = reload_we ? entry_t'(resp_q.rdata[EntryW-1:0]) : overflow_entry;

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

  slot_state_e        decide_state;
  idx_result_e        decide_result;
  block_t             decide_block;
  index_loc_t         decide_loc;
  dom_t               decide_domain;
  digest_t            decide_digest;
  logic               decide_write_valid;
  logic               decide_table_full;

  always_comb begin
    for (int slot = 0; slot < OpSlots; slot++) begin
      decide_want[slot] = slot_state[slot] == SlotDecide;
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
    decide_state = SlotRespond;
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
        decide_state  = SlotWrite;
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
          decide_state = SlotRespond;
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
            decide_state  = SlotWrite;
          end
        end else if (decide_ctx.loc.kind == LocOverflow) begin
          if (overflow_valid[decide_loc_slot] &&
              (overflow_block[decide_loc_slot] == decide_ctx.block)) begin
            decide_result = IdxDone;
            decide_state = SlotWrite;
            decide_domain = overflow_domain[decide_loc_slot];
            decide_digest = overflow_digest[decide_loc_slot];
            overflow_we = 1'b1;
            overflow_index = decide_loc_slot;
            overflow_entry.valid = 1'b0;
          end
        end
      end
    endcase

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
          if ((busy_vec == '0) && !rsp_valid) begin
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

  op_mask_t rsp_want;
  logic     rsp_gnt_valid;
  op_mask_t rsp_gnt;
  op_id_t   rsp_id;
  logic     rsp_in_ready;
  logic     rsp_fire;
  idx_rsp_t rsp_data;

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
    rsp_data.loc = slot_ctx[rsp_id].loc;
    if (slot_result[rsp_id] != IdxMiss) begin
      rsp_data.domain = slot_ctx[rsp_id].domain;
      rsp_data.digest = slot_ctx[rsp_id].digest;
      rsp_data.block  = slot_ctx[rsp_id].block;
    end
  end

  cbg_skid #(
      .payload_t(idx_rsp_t)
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

  // Locks end at the write issue, or at the decision when nothing is written
  always_comb begin
    release_vec = '0;
    if (issue_fire && !load_issue && issue_is_write) release_vec[issue_id] = 1'b1;
    if (decide_valid && (decide_state == SlotRespond)) release_vec[decide_id] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < OpSlots; slot++) begin
        slot_state[slot] <= SlotFree;
        slot_deps[slot] <= '0;
        slot_locked[slot] <= 1'b0;
        slot_issue[slot] <= '0;
        slot_pending[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < OpSlots; slot++) begin
        slot_deps[slot] <= slot_deps[slot] & ~release_vec;
        if (release_vec[slot]) slot_locked[slot] <= 1'b0;
        if ((slot_state[slot] == SlotWait) && ((slot_deps[slot] & ~release_vec) == '0)) begin
          slot_state[slot] <= (slot_issue[slot] != '0) ? SlotRead : SlotDecide;
        end
        if ((slot_state[slot] == SlotRead) && (slot_issue[slot] == '0) &&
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
      if (resp_valid_q && !resp_is_reload) begin
        if (resp_is_write) begin
          slot_state[resp_id] <= SlotRespond;
        end else begin
          slot_pending[resp_id][resp_line] <= 1'b0;
        end
      end

      // Decision
      if (decide_valid) slot_state[decide_id] <= decide_state;

      // Response sent
      if (rsp_fire) slot_state[rsp_id] <= SlotFree;

      // New operation
      if (alloc_fire) begin
        slot_state[alloc_id] <= SlotWait;
        slot_deps[alloc_id] <= alloc_conflicts & ~release_vec;
        slot_locked[alloc_id] <= alloc_ctx.keyed;
        slot_issue[alloc_id] <= alloc_lines;
        slot_pending[alloc_id] <= '0;
      end
    end
  end

  // Slot data
  always_ff @(posedge clk) begin
    if (resp_valid_q && !resp_is_reload && !resp_is_write) begin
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

    if (decide_valid) begin
      slot_result[decide_id] <= decide_result;
      slot_write_valid[decide_id] <= decide_write_valid;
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
  assign unused_inputs = ^{tbl_wr_valid, tbl_wr, rsp_gnt, decide_gnt, issue_gnt, resp_q.error,
                           resp_q.rdata[LineW-1:EntryW], glb_cfg, issue_ctx, resp_ctx, decide_ctx};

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
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_q && !resp_is_reload
                   && !resp_is_write |-> slot_pending[resp_id][resp_line])
  else $error("read answer for a line that was not read");
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_q && !resp_is_reload
                   && resp_is_write |-> slot_state[resp_id] == SlotWriteWait)
  else $error("write answer for a slot that did not write");
  assert property (@(posedge clk) disable iff (!rst_n) reload_we |-> load_state != LoadIdle)
  else $error("reload answer outside a reload");

  // No request while the overflow store reloads
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> !req_ready)
  else $error("request accepted during the overflow reload");

  // A slot waits only on busy slots
  for (genvar slot = 0; slot < OpSlots; slot++) begin : g_slot_checks
    assert property (@(posedge clk) disable iff (!rst_n) (slot_deps[slot] & free_vec) == '0)
    else $error("slot waits on a free slot");
    assert property (@(posedge clk) disable iff (!rst_n) slot_state[slot] == SlotFree |-> !slot_locked[
        slot])
    else $error("free slot holds a lock");
  end

  // Overflow store writes are exclusive
  assert property (@(posedge clk) disable iff (!rst_n) !(overflow_we && reload_we))
  else $error("decision and reload write the overflow store together");
`endif

endmodule
