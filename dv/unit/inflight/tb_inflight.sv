// Unit testbench of the sequencer with behavioural servers and a replay checker

module tb_inflight;
  import cbg_pkg::*;

  // The layout configuration by default, the full one with CBG_TB_FULL
`ifdef CBG_TB_FULL
  localparam cbg_cfg_t Cfg = CbgCfgFull;
`else
  localparam cbg_cfg_t Cfg = CbgCfgLayout;
`endif
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumBufs = Cfg.NumBufs;
  localparam int unsigned NumNs = Cfg.NumNs;
  localparam int unsigned MaxChunks = 16;
  localparam int unsigned MaxBlocks = 64;
  localparam int unsigned IndexSlots = 64;

  typedef logic [63:0] content_t;

  typedef struct {
    int unsigned  id;
    task_kind_e   kind;
    int unsigned  ns;
    int unsigned  chunk;
    sector_mask_t sectors;
    content_t     data;
    logic         dedup;
    logic         verify;
    logic         fua;
    logic         has_buf;
    int unsigned  buf_id;
    status_t      expect_status;
    status_t      status;
    bit           done;
    content_t     read_result;
    bit           read_seen;
    bit           dram_error;
    bit           committed;
    bit           synced;
    bit           sync_all;
    bit           flushed;
    bit           hashed;
    bit           pinned;
    bit           pin_dropped;
    bit           waited;
    digest_t      digest;
    longint       acquired_at;
    longint       committed_at;
    block_t       freeing_block;
  } task_rec_t;

  // Clock, reset, run control
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  string test_name;
  int unsigned seed;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 400000;

  // Knobs
  int unsigned num_tasks = 400;
  int unsigned num_chunks = 4;
  int unsigned num_contents = 4;
  int unsigned num_blocks = 24;
  int unsigned lat_max = 30;
  int unsigned ready_pct = 80;
  int unsigned dma_err_pct = 0;
  int unsigned media_err_pct = 0;
  int unsigned corrupt_pct = 0;
  int unsigned pin_delay = 0;
  int unsigned read_delay = 0;
  int unsigned shared_tags = NumTags - 8;
  int unsigned tag_floor = 4;
  int unsigned sha_burst = 0;
  int unsigned done_ready_pct = 90;
  longint unsigned count_limit = 64'hFFFF_FFFF;
  bit collide = 0;
  bit mode_dedup = 1;
  bit mode_verify = 0;
  bit mode_partial = 0;
  int unsigned pct_write = 60;
  int unsigned pct_read = 25;
  int unsigned pct_zeroes = 5;
  int unsigned pct_dealloc = 5;
  int unsigned fua_pct = 10;
  int unsigned dram_err_pct = 0;
  // Operations that may get a DRAM error: bits 0 to 3 are the index
  // operations, bit 4 + op the map operations
  logic [15:0] dram_err_ops = '1;
  int target_op = -1;

  // DUT ports
  glb_cfg_t glb_cfg;
  ns_cfg_t ns_cfg[NumNs];
  logic [NumNs-1:0] tag_ns_ok;
  logic tag_alloc_valid = 1'b0;
  ns_t tag_alloc_ns = '0;
  logic tag_alloc_ready;
  tag_t tag_alloc_tag;
  logic task_new_valid = 1'b0;
  logic task_new_ready;
  task_new_t task_new;
  logic dma_req_valid, dma_req_ready = 1'b0;
  dma_req_t dma_req;
  logic dma_rsp_valid = 1'b0, dma_rsp_ready;
  dma_rsp_t dma_rsp;
  logic sha_req_valid, sha_req_ready = 1'b0;
  sha_req_t sha_req;
  logic sha_rsp_valid = 1'b0, sha_rsp_ready;
  sha_rsp_t sha_rsp;
  logic idx_req_valid, idx_req_ready = 1'b0;
  idx_req_t idx_req;
  logic idx_rsp_valid = 1'b0, idx_rsp_ready;
  idx_rsp_t idx_rsp;
  logic map_req_valid, map_req_ready = 1'b0;
  map_req_t map_req;
  logic map_rsp_valid = 1'b0, map_rsp_ready;
  map_rsp_t map_rsp;
  logic be_req_valid, be_req_ready = 1'b0;
  be_req_t be_req;
  logic be_rsp_valid = 1'b0, be_rsp_ready;
  be_rsp_t be_rsp;
  logic buf_ref_valid;
  buf_ref_t buf_ref;
  logic [NumBufs-1:0] buf_nonzero;
  logic task_done_valid;
  logic task_done_ready = 1'b0;
  task_done_t task_done;
  logic tasks_idle;
  stat_t stats;

  cbg_inflight #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .glb_cfg        (glb_cfg),
      .ns_cfg         (ns_cfg),
      .tag_ns_ok      (tag_ns_ok),
      .tag_alloc_valid(tag_alloc_valid),
      .tag_alloc_ns   (tag_alloc_ns),
      .tag_alloc_ready(tag_alloc_ready),
      .tag_alloc_tag  (tag_alloc_tag),
      .task_new_valid (task_new_valid),
      .task_new_ready (task_new_ready),
      .task_new       (task_new),
      .dma_req_valid  (dma_req_valid),
      .dma_req_ready  (dma_req_ready),
      .dma_req        (dma_req),
      .dma_rsp_valid  (dma_rsp_valid),
      .dma_rsp_ready  (dma_rsp_ready),
      .dma_rsp        (dma_rsp),
      .sha_req_valid  (sha_req_valid),
      .sha_req_ready  (sha_req_ready),
      .sha_req        (sha_req),
      .sha_rsp_valid  (sha_rsp_valid),
      .sha_rsp_ready  (sha_rsp_ready),
      .sha_rsp        (sha_rsp),
      .idx_req_valid  (idx_req_valid),
      .idx_req_ready  (idx_req_ready),
      .idx_req        (idx_req),
      .idx_rsp_valid  (idx_rsp_valid),
      .idx_rsp_ready  (idx_rsp_ready),
      .idx_rsp        (idx_rsp),
      .map_req_valid  (map_req_valid),
      .map_req_ready  (map_req_ready),
      .map_req        (map_req),
      .map_rsp_valid  (map_rsp_valid),
      .map_rsp_ready  (map_rsp_ready),
      .map_rsp        (map_rsp),
      .be_req_valid   (be_req_valid),
      .be_req_ready   (be_req_ready),
      .be_req         (be_req),
      .be_rsp_valid   (be_rsp_valid),
      .be_rsp_ready   (be_rsp_ready),
      .be_rsp         (be_rsp),
      .buf_ref_valid  (buf_ref_valid),
      .buf_ref        (buf_ref),
      .buf_nonzero    (buf_nonzero),
      .task_done_valid(task_done_valid),
      .task_done_ready(task_done_ready),
      .task_done      (task_done),
      .tasks_idle     (tasks_idle),
      .stats          (stats)
  );

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  task_rec_t tasks[$];
  int tag_task[NumTags];
  int chunk_order[NumNs][MaxChunks][$];

  content_t buf_content[NumBufs];
  bit buf_held[NumBufs];

  l2p_entry_t l2p[NumNs][MaxChunks];
  longint unsigned count[MaxBlocks];
  index_loc_t block_loc[MaxBlocks];
  content_t flash[MaxBlocks];
  block_t ring[$];
  int unsigned be_reads_open[MaxBlocks];

  typedef struct {
    bit      valid;
    dom_t    domain;
    digest_t digest;
    block_t  block;
  } index_entry_t;
  index_entry_t index_slot[IndexSlots];

  // Cover counts
  int unsigned cover_pin_failed = 0;
  int unsigned cover_saturated = 0;
  int unsigned cover_dying = 0;
  int unsigned cover_freed = 0;
  int unsigned cover_acquire_b2b = 0;
  int unsigned cover_release_acquire = 0;
  int unsigned cover_read_overlap = 0;
  int unsigned cover_mismatch = 0;
  int unsigned cover_capacity = 0;
  int unsigned cover_waited = 0;
  int unsigned cover_delete_skipped = 0;
  int unsigned cover_insert_b2b = 0;
  int unsigned cover_dram_error[16] = '{default: 0};
  int unsigned cover_sync = 0;
  int unsigned cover_sync_all = 0;
  int unsigned cover_sync_overtaken = 0;
  int unsigned cover_class[4] = '{default: 0};
  bit dram_errors_seen = 0;
  int unsigned cover_error_read = 0;
  int unsigned cover_error_dropped_pin = 0;
  int unsigned cover_error_write_fault = 0;

  function automatic digest_t digest_of(content_t content);
    logic [63:0] top;
    top = collide ? 64'h0123_4567_89AB_CDEF : content ^ 64'h9E37_79B9_7F4A_7C15;
    return {top, content ^ 64'hC2B2_AE3D_27D4_EB4F, ~content, content};
  endfunction

  function automatic content_t merge(content_t old, content_t data, sector_mask_t sectors);
    content_t result;
    for (int sector = 0; sector < 8; sector++) begin
      result[sector*8+:8] = sectors[sector] ? data[sector*8+:8] : old[sector*8+:8];
    end
    return result;
  endfunction

  function automatic bit on_ring(block_t block);
    foreach (ring[position]) if (ring[position] == block) return 1;
    return 0;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic void fail_first(int id, status_t status);
    if (tasks[id].expect_status == StsSuccess) tasks[id].expect_status = status;
  endfunction

  // DRAM error on an index (0 to 3) or map (4 + op) operation of one task
  function automatic bit dram_error(int id, int op);
    if (!dram_err_ops[op] || !chance(dram_err_pct)) return 0;
    tasks[id].dram_error = 1;
    fail_first(id, StsInternalError);
    cover_dram_error[op]++;
    dram_errors_seen = 1;
    if (tasks[id].kind == KindRead) cover_error_read++;
    else if (tasks[id].pin_dropped && !tasks[id].committed) cover_error_dropped_pin++;
    else if (tasks[id].expect_status == StsWriteFault) cover_error_write_fault++;
    return 1;
  endfunction

  // After a DRAM error the task's normal path ends, so it asks no server for
  // anything more
  function automatic void check_no_request(tag_t tag, string server);
    int id;
    id = tag_task[tag];
    if (id >= 0 && tasks[id].dram_error && !tasks[id].done)
      $error("task %0d asks %s after its DRAM error", id, server);
  endfunction

  always_comb begin
    for (int index = 0; index < int'(NumBufs); index++) begin
      buf_nonzero[index] = buf_content[index] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Digest queue model
  // ---------------------------------------------------------------------------

  // Tasks that acquired a digest key and have not released it yet, owners and
  // waiters alike. A writer acquires when its SHA response is taken, and it
  // has waited when an older task of its key is still here. Releases follow
  // the ownership rule: the pin answer of a hit, the index location write of
  // a miss, or the answer that ends the task's path early.
  typedef struct {
    int          id;
    logic [63:0] key;
  } holder_t;
  holder_t holders[$];

  function automatic logic [63:0] key_of(int unsigned ns, digest_t digest);
    return {dom_t'(ns / 2), digest[DigestW-1-:60]};
  endfunction

  function automatic bit acquire(int id, logic [63:0] key);
    bit queued;
    queued = 0;
    foreach (holders[position]) if (holders[position].key == key) queued = 1;
    holders.push_back('{id, key});
    return queued;
  endfunction

  function automatic void release_key(int id);
    foreach (holders[position]) begin
      if (holders[position].id == id) begin
        holders.delete(position);
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Server models: random latency, random response order, ready back-pressure
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    dma_req_t req;
  } dma_job_t;
  typedef struct {
    longint unsigned due;
    sha_req_t req;
  } sha_job_t;
  typedef struct {
    longint unsigned due;
    idx_req_t req;
  } idx_job_t;
  typedef struct {
    longint unsigned due;
    map_req_t req;
  } map_job_t;
  typedef struct {
    longint unsigned due;
    be_req_t req;
  } be_job_t;

  dma_job_t dma_jobs[$];
  sha_job_t sha_jobs[$];
  idx_job_t idx_jobs[$];
  map_job_t map_jobs[$];
  be_job_t  be_jobs [$];

  function automatic longint unsigned due_after(int unsigned extra);
    return cycle + 1 + $urandom_range(lat_max) + extra;
  endfunction

  // Pick a random job that is due, or -1
  function automatic int pick_due(longint unsigned due[$]);
    int candidates[$];
    foreach (due[position]) if (due[position] <= cycle) candidates.push_back(position);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // DMA
  always @(posedge clk) begin
    if (rst_n) begin
      longint unsigned due[$];
      int pick;
      due.delete();
      if (dma_req_valid && dma_req_ready) begin
        check_no_request(dma_req.tag, "DMA");
        dma_jobs.push_back('{due_after(0), dma_req});
      end
      if (dma_rsp_valid && dma_rsp_ready) dma_rsp_valid <= 1'b0;
      if (!dma_rsp_valid || dma_rsp_ready) begin
        foreach (dma_jobs[position]) due.push_back(dma_jobs[position].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          dma_req_t req;
          int id;
          req = dma_jobs[pick].req;
          dma_jobs.delete(pick);
          id = tag_task[req.tag];
          dma_rsp.tag <= req.tag;
          dma_rsp.status <= StsSuccess;
          if (!buf_held[req.buf_id] && req.op != DmaZeroHost)
            $error("DMA on buffer %0d, which is not held", req.buf_id);
          if (chance(dma_err_pct)) begin
            dma_rsp.status <= StsDataTransferError;
            fail_first(id, StsDataTransferError);
          end else begin
            case (req.op)
              DmaToBuffer:
              buf_content[req.buf_id] =
                  merge(buf_content[req.buf_id], tasks[id].data, tasks[id].sectors);
              DmaToHost: begin
                tasks[id].read_result = buf_content[req.buf_id];
                tasks[id].read_seen   = 1;
              end
              default: begin
                tasks[id].read_result = '0;
                tasks[id].read_seen   = 1;
              end
            endcase
          end
          dma_rsp_valid <= 1'b1;
        end
      end
      dma_req_ready <= chance(ready_pct);
    end else begin
      dma_rsp_valid <= 1'b0;
      dma_req_ready <= 1'b0;
      dma_jobs.delete();
    end
  end

  // SHA: with sha_burst, responses wait until that many are queued
  bit sha_release = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      longint unsigned due[$];
      int pick;
      due.delete();
      if (sha_req_valid && sha_req_ready) begin
        check_no_request(sha_req.tag, "SHA");
        sha_jobs.push_back('{due_after(0), sha_req});
      end
      if (sha_rsp_valid && sha_rsp_ready) begin
        int id;
        id = tag_task[sha_rsp.tag];
        tasks[id].acquired_at = longint'(cycle);
        tasks[id].waited = acquire(id, key_of(tasks[id].ns, sha_rsp.digest));
        sha_rsp_valid <= 1'b0;
      end
      if (sha_burst != 0 && sha_jobs.size() >= sha_burst) sha_release = 1;
      if (sha_burst != 0 && sha_jobs.size() == 0) sha_release = 0;
      if ((!sha_rsp_valid || sha_rsp_ready) && (sha_burst == 0 || sha_release)) begin
        foreach (sha_jobs[position]) due.push_back(sha_burst != 0 ? 0 : sha_jobs[position].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          sha_req_t req;
          req = sha_jobs[pick].req;
          sha_jobs.delete(pick);
          if (!buf_held[req.buf_id]) $error("hash of buffer %0d, which is not held", req.buf_id);
          tasks[tag_task[req.tag]].hashed = 1;
          sha_rsp.tag <= req.tag;
          sha_rsp.digest <= digest_of(buf_content[req.buf_id]);
          sha_rsp_valid <= 1'b1;
        end
      end
      sha_req_ready <= chance(ready_pct);
    end else begin
      sha_rsp_valid <= 1'b0;
      sha_req_ready <= 1'b0;
      sha_jobs.delete();
    end
  end

  // Index
  function automatic int find_digest(dom_t domain, digest_t digest);
    foreach (index_slot[slot])
    if (index_slot[slot].valid && index_slot[slot].domain == domain &&
        index_slot[slot].digest == digest)
      return slot;
    return -1;
  endfunction

  idx_op_e idx_rsp_op;
  always @(posedge clk) begin
    if (rst_n) begin
      longint unsigned due[$];
      int pick;
      due.delete();
      if (idx_req_valid && idx_req_ready) begin
        check_no_request(idx_req.tag, "the index");
        idx_jobs.push_back('{due_after(0), idx_req});
      end
      if (idx_rsp_valid && idx_rsp_ready) begin
        int id;
        id = tag_task[idx_rsp.tag];
        case (idx_rsp_op)
          IdxLookup: if (idx_rsp.result == IdxError) release_key(id);
          IdxUpsert: if (idx_rsp.result != IdxDone) release_key(id);
          IdxReadLoc:
          if (idx_rsp.result == IdxDone && idx_rsp.block == tasks[id].freeing_block)
            void'(acquire(id, key_of(tasks[id].ns, idx_rsp.digest)));
          default: release_key(id);
        endcase
        idx_rsp_valid <= 1'b0;
      end
      if (!idx_rsp_valid || idx_rsp_ready) begin
        foreach (idx_jobs[position]) due.push_back(idx_jobs[position].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          idx_req_t req;
          idx_rsp_t rsp;
          int slot;
          req = idx_jobs[pick].req;
          idx_jobs.delete(pick);
          rsp = '0;
          rsp.tag = req.tag;
          // A DRAM error answers with junk and changes nothing
          if (dram_error(tag_task[req.tag], int'(req.op))) begin
            rsp.result = IdxError;
            rsp.block = block_t'($urandom_range(num_blocks - 1));
            rsp.digest = digest_of({$urandom, $urandom});
            rsp.loc = '{LocBucket, 30'($urandom_range(IndexSlots - 1)), 6'd0};
          end else
            case (req.op)
              IdxLookup: begin
                slot = find_digest(req.domain, req.digest);
                if (slot >= 0) begin
                  rsp.result = IdxHit;
                  rsp.block = index_slot[slot].block;
                  rsp.loc = '{LocBucket, 30'(slot), 6'd0};
                end else begin
                  rsp.result = IdxMiss;
                end
              end
              IdxUpsert: begin
                slot = find_digest(req.domain, req.digest);
                if (slot < 0) begin
                  foreach (index_slot[free_slot]) begin
                    if (!index_slot[free_slot].valid && slot < 0) slot = free_slot;
                  end
                end
                if (slot >= 0) begin
                  index_slot[slot] = '{1, req.domain, req.digest, req.block};
                  rsp.result = IdxDone;
                  rsp.loc = '{LocBucket, 30'(slot), 6'd0};
                end else begin
                  rsp.result = IdxNotIndexed;
                end
                if (on_ring(req.block)) $error("upsert names block %0d on the ring", req.block);
              end
              IdxReadLoc: begin
                slot = int'(req.loc.bucket);
                if (index_slot[slot].valid) begin
                  rsp.result = IdxDone;
                  rsp.domain = index_slot[slot].domain;
                  rsp.digest = index_slot[slot].digest;
                  rsp.block  = index_slot[slot].block;
                end else begin
                  rsp.result = IdxMiss;
                end
              end
              default: begin
                slot = int'(req.loc.bucket);
                if (index_slot[slot].valid && index_slot[slot].block == req.block) begin
                  index_slot[slot].valid = 0;
                  rsp.result = IdxDone;
                end else begin
                  rsp.result = IdxMiss;
                  cover_delete_skipped++;
                end
              end
            endcase
          idx_rsp <= rsp;
          idx_rsp_op <= req.op;
          idx_rsp_valid <= 1'b1;
        end
      end
      idx_req_ready <= chance(ready_pct);
    end else begin
      idx_rsp_valid <= 1'b0;
      idx_req_ready <= 1'b0;
      idx_jobs.delete();
    end
  end

  // Map: L2P, counts, locations and the free ring
  map_op_e map_rsp_op;
  int unsigned sync_open[NumNs][MaxChunks] = '{default: 0};

  always @(posedge clk) begin
    if (rst_n) begin
      longint unsigned due[$];
      int pick;
      due.delete();
      if (map_req_valid && map_req_ready) begin
        check_no_request(map_req.tag, "the map");
        if ((map_req.op == MapL2pUpdate || map_req.op == MapL2pLookup) &&
            sync_open[map_req.ns][map_req.chunk] != 0)
          cover_sync_overtaken++;
        if (map_req.op == MapL2pSync) sync_open[map_req.ns][map_req.chunk]++;
        map_jobs.push_back('{due_after((map_req.op == MapPin) ? pin_delay : 0), map_req});
      end
      if (map_rsp_valid && map_rsp_ready) begin
        int id;
        id = tag_task[map_rsp.tag];
        case (map_rsp_op)
          MapPin: if (map_rsp.result == MapOk || map_rsp.result == MapError) release_key(id);
          MapAlloc: if (map_rsp.result != MapOk) release_key(id);
          MapSetLoc: release_key(id);
          MapL2pUpdate: if (map_rsp.result == MapOk) tasks[id].committed_at = longint'(cycle);
          default: ;
        endcase
        map_rsp_valid <= 1'b0;
      end
      if (!map_rsp_valid || map_rsp_ready) begin
        foreach (map_jobs[position]) due.push_back(map_jobs[position].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          map_req_t req;
          map_rsp_t rsp;
          int id;
          req = map_jobs[pick].req;
          map_jobs.delete(pick);
          id = tag_task[req.tag];
          rsp = '0;
          rsp.tag = req.tag;
          rsp.result = MapOk;
          if (req.op == MapL2pSync) sync_open[req.ns][req.chunk]--;
          // A DRAM error answers with junk and changes nothing
          if (dram_error(id, 4 + int'(req.op))) begin
            rsp.result = MapError;
            rsp.entry = '{MapBlock, block_t'($urandom_range(num_blocks - 1))};
            rsp.block = block_t'($urandom_range(num_blocks - 1));
            rsp.loc = '{LocBucket, 30'($urandom_range(IndexSlots - 1)), 6'd0};
          end else
            case (req.op)
              MapL2pLookup: rsp.entry = l2p[req.ns][req.chunk];
              MapL2pUpdate: begin
                rsp.entry = l2p[req.ns][req.chunk];
                l2p[req.ns][req.chunk] = req.entry;
                tasks[id].committed = 1;
                if (req.entry.state == MapBlock && count[req.entry.block] == 0)
                  $error("L2P update names block %0d with count 0", req.entry.block);
              end
              MapPin: begin
                if (on_ring(req.block)) $error("pin reaches block %0d on the ring", req.block);
                if (count[req.block] == 0) begin
                  rsp.result = MapDying;
                  cover_dying++;
                end else if (count[req.block] >= count_limit) begin
                  rsp.result = MapSaturated;
                  cover_saturated++;
                end else begin
                  count[req.block]++;
                  tasks[id].pinned = 1;
                end
              end
              MapAlloc: begin
                if (ring.size() == 0) begin
                  rsp.result = MapRingEmpty;
                  fail_first(id, StsCapacityExceeded);
                  cover_capacity++;
                end else begin
                  rsp.block = ring.pop_front();
                  count[rsp.block] = 1;
                  block_loc[rsp.block] = '0;
                end
              end
              MapDecrement: begin
                if (count[req.block] == 0) $error("decrement of block %0d at count 0", req.block);
                else count[req.block]--;
                if (count[req.block] == 0) begin
                  rsp.result = MapReachedZero;
                  rsp.loc = block_loc[req.block];
                  tasks[id].freeing_block = req.block;
                end
              end
              MapSetLoc: begin
                if (on_ring(req.block)) $error("location set on block %0d on the ring", req.block);
                block_loc[req.block] = req.loc;
              end
              MapPush: begin
                if (count[req.block] != 0)
                  $error("push of block %0d with count %0d", req.block, count[req.block]);
                if (on_ring(req.block)) $error("push of block %0d twice", req.block);
                foreach (index_slot[slot])
                if (index_slot[slot].valid && index_slot[slot].block == req.block)
                  $error("push of block %0d, still indexed", req.block);
                ring.push_back(req.block);
                cover_freed++;
              end
              MapL2pSync: begin
                // Only a FUA task syncs, and only the chunk it has just changed
                if (!tasks[id].fua || !tasks[id].committed || tasks[id].synced ||
                  int'(req.ns) != tasks[id].ns || int'(req.chunk) != tasks[id].chunk)
                  $error(
                      "L2P sync of ns %0d chunk %0d from task %0d (fua %0d committed %0d)",
                      req.ns,
                      req.chunk,
                      id,
                      tasks[id].fua,
                      tasks[id].committed
                  );
                tasks[id].synced = 1;
                cover_sync++;
              end
              MapSyncAll: begin
                if (tasks[id].kind != KindFlush || tasks[id].sync_all)
                  $error("sync of all lines from task %0d of kind %0d", id, tasks[id].kind);
                tasks[id].sync_all = 1;
                cover_sync_all++;
              end
              default: $error("map operation %0d", req.op);
            endcase
          map_rsp <= rsp;
          map_rsp_op <= req.op;
          map_rsp_valid <= 1'b1;
        end
      end
      map_req_ready <= chance(ready_pct);
    end else begin
      map_rsp_valid <= 1'b0;
      map_req_ready <= 1'b0;
      map_jobs.delete();
      foreach (sync_open[ns, chunk]) sync_open[ns][chunk] = 0;
    end
  end

  // Back end
  be_op_e be_rsp_op;
  always @(posedge clk) begin
    if (rst_n) begin
      longint unsigned due[$];
      int pick;
      due.delete();
      if (be_req_valid && be_req_ready) begin
        check_no_request(be_req.tag, "the back end");
        // A Flush flushes the back end only after its L2P lines are in DRAM
        if (be_req.op == BeFlush && tasks[tag_task[be_req.tag]].kind == KindFlush &&
            !tasks[tag_task[be_req.tag]].sync_all)
          $error("back-end flush of task %0d before its sync", tag_task[be_req.tag]);
        be_jobs.push_back('{due_after((be_req.op == BeRead) ? read_delay : 0), be_req});
        if (be_req.op == BeRead) begin
          be_reads_open[be_req.block]++;
          if (be_reads_open[be_req.block] > 1) cover_read_overlap++;
        end
      end
      if (be_rsp_valid && be_rsp_ready) begin
        if (be_rsp_op == BeWrite && be_rsp.result != BeOk) release_key(tag_task[be_rsp.tag]);
        be_rsp_valid <= 1'b0;
      end
      if (!be_rsp_valid || be_rsp_ready) begin
        foreach (be_jobs[position]) due.push_back(be_jobs[position].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          be_req_t req;
          int id;
          req = be_jobs[pick].req;
          be_jobs.delete(pick);
          id = tag_task[req.tag];
          be_rsp.tag <= req.tag;
          be_rsp.result <= BeOk;
          if (req.op != BeFlush && !buf_held[req.buf_id])
            $error("back-end operation %0d on buffer %0d, which is not held", req.op, req.buf_id);
          case (req.op)
            BeWrite: begin
              if (on_ring(req.block) || count[req.block] == 0)
                $error("write of free block %0d", req.block);
              if (chance(media_err_pct)) begin
                be_rsp.result <= BeMediaErr;
                fail_first(id, StsWriteFault);
              end else begin
                flash[req.block] = buf_content[req.buf_id];
              end
            end
            BeRead: begin
              be_reads_open[req.block]--;
              if (on_ring(req.block)) $error("read of block %0d on the ring", req.block);
              if (chance(media_err_pct)) begin
                be_rsp.result <= BeMediaErr;
                fail_first(id, StsUnrecoveredRead);
              end else begin
                buf_content[req.buf_id] =
                    merge(buf_content[req.buf_id], flash[req.block], req.sectors);
              end
            end
            BeVerify: begin
              if (on_ring(req.block)) $error("verify of block %0d on the ring", req.block);
              if (flash[req.block] != buf_content[req.buf_id] || chance(corrupt_pct)) begin
                be_rsp.result <= BeMismatch;
                tasks[id].pin_dropped = 1;
                cover_mismatch++;
              end
            end
            BeZeroFill: buf_content[req.buf_id] = merge(buf_content[req.buf_id], '0, req.sectors);
            BeFlush: begin
              if (tasks[id].kind == KindFlush) tasks[id].flushed = 1;
            end
            default: ;
          endcase
          be_rsp_op <= req.op;
          be_rsp_valid <= 1'b1;
        end
      end
      be_req_ready <= chance(ready_pct);
    end else begin
      be_rsp_valid <= 1'b0;
      be_req_ready <= 1'b0;
      be_jobs.delete();
    end
  end

  // Class and span of a result, and the syncs that must come before it
  function automatic void check_result(int id);
    ct_class_e expect_class;
    logic [SpanW-1:0] expect_span;
    expect_class = CtNone;
    expect_span  = '0;
    // Every hashed chunk has a class, a partial Write Zeroes that left data
    // in the chunk too
    if (task_done.status == StsSuccess && tasks[id].hashed) begin
      if (tasks[id].pinned && !tasks[id].pin_dropped)
        expect_class = tasks[id].waited ? CtDupWaited : CtDuplicate;
      else expect_class = CtUnique;
      expect_span = SpanW'(tasks[id].committed_at - tasks[id].acquired_at);
    end
    cover_class[task_done.ct_class]++;
    if (task_done.ct_class != expect_class || task_done.span != expect_span)
      $error(
          "task %0d reports class %0d span %0d, expected class %0d span %0d",
          id,
          task_done.ct_class,
          task_done.span,
          expect_class,
          expect_span
      );
    if (task_done.status == StsSuccess && tasks[id].fua && tasks[id].committed && !tasks[id].synced)
      $error("FUA task %0d reports before its L2P sync", id);
    if (task_done.status == StsSuccess && tasks[id].kind == KindFlush &&
        !(tasks[id].sync_all && tasks[id].flushed))
      $error("Flush task %0d reports before its sync and back-end flush", id);
  endfunction

  // Buffer releases and results
  always @(posedge clk) begin
    if (rst_n) begin
      if (buf_ref_valid) begin
        if (buf_ref.op != BufRelease || !buf_held[buf_ref.buf_id])
          $error("release of buffer %0d, which is not held", buf_ref.buf_id);
        buf_held[buf_ref.buf_id] = 0;
      end
      if (task_done_valid && task_done_ready) begin
        int id;
        id = tag_task[task_done.tag];
        if (trace) $display("%0d result tag %0d task %0d", cycle, task_done.tag, id);
        if (id < 0 || tasks[id].done) $error("result for tag %0d without a task", task_done.tag);
        else begin
          tasks[id].done   = 1;
          tasks[id].status = task_done.status;
          if (task_done.ct_class == CtDupWaited) cover_waited++;
          check_result(id);
        end
      end
      task_done_ready <= chance(done_ready_pct);
      if (stats.pin_failed) cover_pin_failed++;
    end
  end

  // Digest table traffic seen at its operation port
  logic [63:0] last_acquire_key;
  logic last_acquire;
  logic [63:0] last_release_key;
  logic last_release;
  always @(posedge clk) begin
    if (rst_n) begin
      logic op_valid;
      op_valid = u_dut.step.digest_op;
      if (op_valid && !u_dut.step.digest_release) begin
        if (last_acquire && last_acquire_key == u_dut.step.digest_key) cover_acquire_b2b++;
        if (last_release && last_release_key == u_dut.step.digest_key) cover_release_acquire++;
      end
      last_acquire <= op_valid && !u_dut.step.digest_release;
      last_acquire_key <= u_dut.step.digest_key;
      last_release <= op_valid && u_dut.step.digest_release;
      last_release_key <= u_dut.step.digest_key;
    end else begin
      last_acquire <= 1'b0;
      last_release <= 1'b0;
    end
  end

  // Hazard inserts of one chunk in consecutive cycles
  logic last_insert;
  logic [NsW+ChunkW-1:0] last_insert_key;
  always @(posedge clk) begin
    if (rst_n) begin
      logic insert;
      logic [NsW+ChunkW-1:0] key;
      insert = u_dut.step.hazard_op && u_dut.step.hazard_kind == 2'd0;
      key = {u_dut.stage3_context.info.ns, u_dut.stage3_context.info.chunk};
      if (insert && last_insert && key == last_insert_key) cover_insert_b2b++;
      last_insert <= insert;
      last_insert_key <= key;
    end else begin
      last_insert <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Task generator
  // ---------------------------------------------------------------------------

  content_t contents[$];
  bit issue_busy = 0;
  task_new_t new_queue[$];
  int new_ids[$];
  task_new_t alloc_queue[$];
  int alloc_ids[$];

  task automatic issue(task_kind_e kind, int unsigned ns, int unsigned chunk, content_t data,
                       sector_mask_t sectors);
    task_rec_t rec;
    task_new_t entry;
    int unsigned buf_id;
    bit has_buf;
    while (issue_busy) @(posedge clk);
    issue_busy = 1;
    has_buf = (kind == KindWrite) || (kind == KindRead) || (kind == KindZeroes && sectors != '1);
    buf_id = 0;
    if (has_buf) begin
      bit found;
      found = 0;
      while (!found) begin
        for (int index = 0; index < int'(NumBufs) && !found; index++) begin
          if (!buf_held[index]) begin
            found  = 1;
            buf_id = index;
          end
        end
        if (!found) @(posedge clk);
      end
      buf_held[buf_id] = 1;
      buf_content[buf_id] = '0;
    end

    rec = '{
        id: tasks.size(),
        kind: kind,
        ns: ns,
        chunk: chunk,
        sectors: sectors,
        data: data,
        dedup: mode_dedup,
        verify: mode_verify,
        fua: chance(fua_pct),
        has_buf: has_buf,
        buf_id: buf_id,
        expect_status: StsSuccess,
        status: StsSuccess,
        done: 0,
        read_result: '0,
        read_seen: 0,
        dram_error: 0,
        committed: 0,
        synced: 0,
        sync_all: 0,
        flushed: 0,
        hashed: 0,
        pinned: 0,
        pin_dropped: 0,
        waited: 0,
        digest: '0,
        acquired_at: 0,
        committed_at: 0,
        freeing_block: '0
    };
    tasks.push_back(rec);

    entry = '0;
    entry.slot = slot_t'(rec.id);
    entry.kind = kind;
    entry.ns = ns_t'(ns);
    entry.domain = dom_t'(ns / 2);
    entry.lba_fmt = mode_partial ? LbaFmt512 : LbaFmt4k;
    entry.chunk = chunk_t'(chunk);
    entry.sectors = sectors;
    entry.dedup = mode_dedup;
    entry.verify = mode_verify;
    entry.fua = rec.fua;
    entry.has_buf = has_buf;
    entry.buf_id = buf_id_t'(buf_id);
    alloc_queue.push_back(entry);
    alloc_ids.push_back(rec.id);
    issue_busy = 0;
  endtask

  // Tag driver. Tags are asked for in issue order, and a granted task goes
  // on to the task_new driver.
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_alloc_valid <= 1'b0;
    end else begin
      if (tag_alloc_valid && tag_alloc_ready) begin
        task_new_t entry;
        int id;
        entry = alloc_queue.pop_front();
        id = alloc_ids.pop_front();
        if (tag_task[tag_alloc_tag] >= 0 && !tasks[tag_task[tag_alloc_tag]].done)
          $error("tag %0d handed out while its task runs", tag_alloc_tag);
        tag_task[tag_alloc_tag] = id;
        if (trace) $display("%0d tag %0d to task %0d", cycle, tag_alloc_tag, id);
        entry.tag = tag_alloc_tag;
        new_queue.push_back(entry);
        new_ids.push_back(id);
      end
      if (alloc_queue.size() != 0) begin
        tag_alloc_valid <= 1'b1;
        tag_alloc_ns <= alloc_queue[0].ns;
      end else begin
        tag_alloc_valid <= 1'b0;
      end
    end
  end

  // task_new driver, so that tag grants and task_new overlap and tasks can be
  // created in consecutive cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      task_new_valid <= 1'b0;
    end else begin
      if (task_new_valid && task_new_ready) begin
        int id;
        id = new_ids.pop_front();
        void'(new_queue.pop_front());
        if (tasks[id].kind != KindFlush) chunk_order[tasks[id].ns][tasks[id].chunk].push_back(id);
      end
      if (new_queue.size() != 0) begin
        task_new <= new_queue[0];
        task_new_valid <= 1'b1;
      end else begin
        task_new_valid <= 1'b0;
      end
    end
  end

  function automatic content_t pick_content();
    return contents[$urandom_range(contents.size()-1)];
  endfunction

  function automatic sector_mask_t pick_sectors();
    if (!mode_partial || chance(40)) return '1;
    return sector_mask_t'($urandom_range(255, 1));
  endfunction

  task automatic issue_random();
    int unsigned roll;
    int unsigned ns;
    int unsigned chunk;
    roll  = $urandom_range(99);
    ns    = $urandom_range(1);
    chunk = $urandom_range(num_chunks - 1);
    if (roll < pct_write) issue(KindWrite, ns, chunk, pick_content(), pick_sectors());
    else if (roll < pct_write + pct_read) issue(KindRead, ns, chunk, '0, pick_sectors());
    else if (roll < pct_write + pct_read + pct_zeroes)
      issue(KindZeroes, ns, chunk, '0, pick_sectors());
    else if (roll < pct_write + pct_read + pct_zeroes + pct_dealloc)
      issue(KindDealloc, ns, chunk, '0, pick_sectors());
    else issue(KindFlush, 0, 0, '0, '1);
  endtask

  task automatic wait_quiet();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (tasks_idle && !task_done_valid && alloc_queue.size() == 0 && new_queue.size() == 0)
        quiet++;
      else quiet = 0;
    end
    foreach (tasks[id])
      if (!tasks[id].done)
        $error(
            "task %0d kind %0d ns %0d chunk %0d has no result",
            id,
            tasks[id].kind,
            tasks[id].ns,
            tasks[id].chunk
        );
  endtask

  // ---------------------------------------------------------------------------
  // Checks at quiescence
  // ---------------------------------------------------------------------------

  task automatic check_store();
    int unsigned refs[MaxBlocks];
    int unsigned on_ring_count[MaxBlocks];
    int unsigned errors;
    errors = 0;
    foreach (refs[block]) begin
      refs[block] = 0;
      on_ring_count[block] = 0;
    end
    for (int ns = 0; ns < 2; ns++) begin
      for (int chunk = 0; chunk < int'(num_chunks); chunk++) begin
        if (l2p[ns][chunk].state == MapBlock) refs[l2p[ns][chunk].block]++;
      end
    end
    foreach (ring[position]) on_ring_count[ring[position]]++;
    // A DRAM error may leave a count too high or a block off the ring, never
    // a count too low or a counted block on the ring
    for (int block = 0; block < int'(num_blocks); block++) begin
      if (dram_errors_seen ? (count[block] < refs[block]) : (count[block] != refs[block])) begin
        $error("block %0d has count %0d and %0d L2P references", block, count[block], refs[block]);
        errors++;
      end
      if (dram_errors_seen ? (on_ring_count[block] + ((count[block] != 0) ? 1 : 0)) > 1 :
          (on_ring_count[block] + ((count[block] != 0) ? 1 : 0)) != 1) begin
        $error("block %0d is on the ring %0d times with count %0d", block, on_ring_count[block],
               count[block]);
        errors++;
      end
    end
    foreach (index_slot[slot]) begin
      if (index_slot[slot].valid) begin
        block_t block;
        block = index_slot[slot].block;
        if (dram_errors_seen ? on_ring(block) : (count[block] == 0))
          $error("index entry %0d names free block %0d", slot, block);
        if (digest_of(flash[block]) != index_slot[slot].digest)
          $error("index entry %0d names block %0d of other content", slot, block);
        for (int other = slot + 1; other < int'(IndexSlots); other++) begin
          if (index_slot[other].valid && index_slot[other].digest == index_slot[slot].digest &&
              index_slot[other].domain == index_slot[slot].domain)
            $error("index entries %0d and %0d hold one digest", slot, other);
        end
      end
    end
    foreach (buf_held[index]) if (buf_held[index]) $error("buffer %0d leaked", index);
    if (!tasks_idle) $error("tags still held at rest");
  endtask

  // Replays every chunk in task order and checks reads, statuses and contents
  task automatic check_replay();
    foreach (tasks[id]) begin
      bit changes;
      changes = tasks[id].kind == KindWrite || tasks[id].kind == KindZeroes ||
          (tasks[id].kind == KindDealloc && tasks[id].sectors == '1);
      if (tasks[id].done && tasks[id].status == StsSuccess && changes && !tasks[id].committed)
        $error("task %0d succeeded without an L2P update", id);
      if (tasks[id].committed && tasks[id].status != StsSuccess && !tasks[id].dram_error)
        $error("task %0d failed with status %h after its L2P update", id, tasks[id].status);
      if (tasks[id].kind == KindRead && tasks[id].status == StsInternalError && tasks[id].read_seen)
        $error("read %0d wrote the host after a DRAM error", id);
      if (tasks[id].done && tasks[id].status != tasks[id].expect_status)
        $error(
            "task %0d kind %0d ended with status %h, expected %h",
            id,
            tasks[id].kind,
            tasks[id].status,
            tasks[id].expect_status
        );
    end
    for (int ns = 0; ns < 2; ns++) begin
      for (int chunk = 0; chunk < int'(num_chunks); chunk++) begin
        content_t content;
        content_t stored;
        content = '0;
        for (int position = 0; position < chunk_order[ns][chunk].size(); position++) begin
          int id;
          id = chunk_order[ns][chunk][position];
          // A task whose L2P update went through counts, even if a later
          // step failed
          if (tasks[id].kind != KindRead && !tasks[id].committed) continue;
          if (tasks[id].kind == KindRead && tasks[id].status != StsSuccess) continue;
          case (tasks[id].kind)
            KindWrite: content = merge(content, tasks[id].data, tasks[id].sectors);
            KindZeroes: content = merge(content, '0, tasks[id].sectors);
            KindDealloc: if (tasks[id].sectors == '1) content = '0;
            KindRead: begin
              if (!tasks[id].read_seen) $error("read %0d returned no data", id);
              else if (merge(
                      '0, tasks[id].read_result, tasks[id].sectors
                  ) != merge(
                      '0, content, tasks[id].sectors
                  ))
                $error(
                    "read %0d of ns %0d chunk %0d returned %h, expected %h",
                    id,
                    ns,
                    chunk,
                    tasks[id].read_result,
                    content
                );
            end
            default: ;
          endcase
        end
        stored = (l2p[ns][chunk].state == MapBlock) ? flash[l2p[ns][chunk].block] : '0;
        if (stored != content)
          $error("ns %0d chunk %0d holds %h, expected %h", ns, chunk, stored, content);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Empty store: every block on the ring, nothing mapped or indexed
  task automatic clear_store();
    tasks.delete();
    alloc_queue.delete();
    alloc_ids.delete();
    new_queue.delete();
    new_ids.delete();
    ring.delete();
    for (int ns = 0; ns < 2; ns++) begin
      for (int chunk = 0; chunk < int'(MaxChunks); chunk++) chunk_order[ns][chunk].delete();
    end
    foreach (tag_task[tag]) tag_task[tag] = -1;
    foreach (buf_content[index]) begin
      buf_content[index] = '0;
      buf_held[index] = 0;
    end
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      for (int chunk = 0; chunk < int'(MaxChunks); chunk++) l2p[ns][chunk] = '0;
    end
    foreach (count[block]) begin
      count[block] = 0;
      block_loc[block] = '0;
      flash[block] = '0;
      be_reads_open[block] = 0;
    end
    for (int block = 0; block < int'(num_blocks); block++) ring.push_back(block_t'(block));
    foreach (index_slot[slot]) index_slot[slot] = '{0, '0, '0, '0};
    holders.delete();
    dram_errors_seen = 0;
  endtask


  task automatic run_random();
    repeat (num_tasks) begin
      issue_random();
      if (chance(5)) repeat ($urandom_range(40)) @(posedge clk);
    end
    wait_quiet();
  endtask

  // Issues the same write to several chunks at once
  task automatic run_same_content(int unsigned writes, content_t data);
    fork
      begin
        for (int chunk = 0; chunk < int'(writes); chunk++) begin
          issue(KindWrite, 0, chunk % num_chunks, data, '1);
        end
      end
    join
    wait_quiet();
  endtask

  function automatic block_t block_of(int unsigned ns, int unsigned chunk);
    return l2p[ns][chunk].block;
  endfunction

  task automatic run_test();
    block_t first_block;
    case (test_name)
      "random", "errors", "verify", "same_chunk", "dedup_off", "partial", "capacity", "collide":
      run_random();
      "same_digest": begin
        // Identical chunks hashed at once
        run_same_content(8, contents[1]);
        if (cover_acquire_b2b == 0) $error("no back-to-back acquire of one digest");
        sha_burst = 0;
        run_random();
      end
      "rewrite_same": begin
        issue(KindWrite, 0, 0, contents[1], '1);
        wait_quiet();
        first_block = block_of(0, 0);
        issue(KindWrite, 0, 0, contents[1], '1);
        wait_quiet();
        if (block_of(0, 0) != first_block || count[first_block] != 1)
          $error("rewrite moved the chunk or changed the count");
        if (cover_freed != 0) $error("rewrite freed a block");
      end
      "overwrite_frees": begin
        issue(KindWrite, 0, 0, contents[1], '1);
        wait_quiet();
        first_block = block_of(0, 0);
        issue(KindWrite, 0, 0, contents[2], '1);
        wait_quiet();
        if (!on_ring(first_block)) $error("overwritten block %0d not freed", first_block);
        issue(KindWrite, 0, 1, contents[1], '1);
        wait_quiet();
        if (block_of(0, 1) == block_of(0, 0)) $error("freed content shared");
      end
      "dying_pin", "pin_before_release": begin
        // Chunk 1 holds A, then A is written to chunk 0 while chunk 1 is deallocated
        repeat (6) begin
          issue(KindWrite, 0, 1, contents[1], '1);
          wait_quiet();
          fork
            issue(KindWrite, 0, 0, contents[1], '1);
            begin
              repeat ($urandom_range(20)) @(posedge clk);
              issue(KindDealloc, 0, 1, '0, '1);
            end
          join
          wait_quiet();
          issue(KindDealloc, 0, 0, '0, '1);
          wait_quiet();
        end
        if (test_name == "dying_pin" && cover_dying == 0) $error("no pin met a dying block");
      end
      "saturate": begin
        repeat (4) run_same_content(num_chunks, contents[1]);
        if (cover_saturated == 0) $error("no pin met a saturated count");
        run_random();
      end
      "reads_overlap": begin
        issue(KindWrite, 0, 0, contents[1], '1);
        wait_quiet();
        repeat (12) issue(KindRead, 0, 0, '0, '1);
        wait_quiet();
        if (cover_read_overlap == 0) $error("reads of one chunk did not overlap");
        if (cover_insert_b2b == 0) $error("no back-to-back hazard insert");
      end
      "read_after_dealloc": begin
        repeat (8) begin
          issue(KindWrite, 0, 0, contents[1], '1);
          wait_quiet();
          if (chance(50)) begin
            issue(KindDealloc, 0, 0, '0, '1);
            issue(KindRead, 0, 0, '0, '1);
          end else begin
            issue(KindRead, 0, 0, '0, '1);
            issue(KindDealloc, 0, 0, '0, '1);
          end
          wait_quiet();
        end
      end
      "reset": begin
        // Reset with tasks in flight, then a fresh store and traffic from the
        // first cycle after reset
        repeat (150) issue_random();
        repeat ($urandom_range(300, 20)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        if (!tasks_idle || tag_ns_ok != '0) $error("tags held or granted in reset");
        clear_store();
        rst_n <= 1'b1;
        run_random();
      end
      "read_overwrite": begin
        // A slow flash read of the old block while the chunk is overwritten
        repeat (10) begin
          issue(KindWrite, 0, 0, pick_content(), '1);
          wait_quiet();
          issue(KindRead, 0, 0, '0, '1);
          issue(KindWrite, 0, 0, pick_content(), '1);
          issue(KindWrite, 0, 1, pick_content(), '1);
          wait_quiet();
        end
      end
      "read_write_race": begin
        repeat (num_tasks) begin
          int unsigned roll;
          roll = $urandom_range(99);
          if (roll < 45) issue(KindWrite, 0, 0, pick_content(), pick_sectors());
          else if (roll < 90) issue(KindRead, 0, 0, '0, '1);
          else issue(KindDealloc, 0, 0, '0, '1);
        end
        wait_quiet();
      end
      "dram_errors": begin
        run_random();
        if (!dram_errors_seen) $error("no DRAM error injected");
      end
      "dram_phase": begin
        run_random();
        if (cover_dram_error[target_op] == 0) $error("no DRAM error on operation %0d", target_op);
        if (target_op == 4 + int'(MapDecrement)) begin
          if (mode_verify && cover_error_dropped_pin == 0)
            $error("no DRAM error on the decrement of a dropped pin");
          if (media_err_pct != 0 && cover_error_write_fault == 0)
            $error("no DRAM error on the decrement after a write fault");
        end
        if (target_op == 4 + int'(MapL2pLookup) && (cover_error_read == 0 ||
            cover_dram_error[target_op] == cover_error_read))
          $error("DRAM errors did not meet both a read and a merge lookup");
      end
      "fua": begin
        run_random();
        if (cover_sync == 0 || cover_sync_overtaken == 0)
          $error("%0d L2P syncs, %0d passed by younger tasks", cover_sync, cover_sync_overtaken);
      end
      "flush": begin
        run_random();
        if (cover_sync_all == 0) $error("no Flush synced");
      end
      "ct_classes": begin
        // Waiters on one owner, a hit at once, then a new content and a zero chunk
        run_same_content(8, contents[1]);
        sha_burst = 0;
        issue(KindWrite, 1, 0, contents[1], '1);
        wait_quiet();
        issue(KindWrite, 1, 1, contents[2], '1);
        issue(KindWrite, 1, 2, '0, '1);
        wait_quiet();
        run_random();
        foreach (cover_class[class_index])
        if (cover_class[class_index] == 0) $error("no result of class %0d", class_index);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // Knobs per test, then plusargs
  task automatic configure();
    case (test_name)
      "errors": begin
        dma_err_pct   = 5;
        media_err_pct = 5;
      end
      "verify": begin
        mode_verify = 1;
        corrupt_pct = 20;
      end
      "dedup_off": mode_dedup = 0;
      "partial": begin
        mode_partial = 1;
        num_chunks   = 3;
      end
      "capacity": begin
        num_blocks   = 6;
        num_contents = 12;
      end
      "collide": collide = 1;
      "same_chunk": num_chunks = 1;
      "same_digest": begin
        sha_burst  = 8;
        num_chunks = 8;
      end
      "dying_pin": pin_delay = 60;
      "read_overwrite": begin
        read_delay   = 200;
        num_blocks   = 3;
        num_contents = 8;
      end
      "saturate": count_limit = 2;
      "read_write_race": begin
        mode_partial = 1;
        num_tasks = 300;
      end
      "dram_errors": dram_err_pct = 3;
      "dram_phase": begin
        string name;
        if (!$value$plusargs("err_op=%s", name)) name = "lookup";
        case (name)
          "lookup": target_op = int'(IdxLookup);
          "upsert": target_op = int'(IdxUpsert);
          "readloc": target_op = int'(IdxReadLoc);
          "delete": target_op = int'(IdxDelete);
          "l2p_lookup": target_op = 4 + int'(MapL2pLookup);
          "l2p_update": target_op = 4 + int'(MapL2pUpdate);
          "pin": target_op = 4 + int'(MapPin);
          "alloc": target_op = 4 + int'(MapAlloc);
          "decrement": target_op = 4 + int'(MapDecrement);
          "setloc": target_op = 4 + int'(MapSetLoc);
          "push": target_op = 4 + int'(MapPush);
          "l2p_sync": target_op = 4 + int'(MapL2pSync);
          "sync_all": target_op = 4 + int'(MapSyncAll);
          default: $fatal(1, "unknown operation %s", name);
        endcase
        dram_err_ops = '0;
        dram_err_ops[target_op] = 1'b1;
        // Many contents over many chunks, so that overwrites free blocks often
        dram_err_pct = 25;
        num_tasks = 600;
        num_contents = 16;
        num_chunks = 8;
        num_blocks = 40;
        if (name == "l2p_sync") fua_pct = 60;
        if (name == "sync_all") pct_write = 45;
      end
      "fua": fua_pct = 60;
      "flush": pct_write = 45;
      "ct_classes": sha_burst = 8;
      default: ;
    endcase
    void'($value$plusargs("tasks=%d", num_tasks));
    void'($value$plusargs("chunks=%d", num_chunks));
    void'($value$plusargs("blocks=%d", num_blocks));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("done_ready_pct=%d", done_ready_pct));
    void'($value$plusargs("dma_err_pct=%d", dma_err_pct));
    void'($value$plusargs("media_err_pct=%d", media_err_pct));
    void'($value$plusargs("corrupt_pct=%d", corrupt_pct));
    void'($value$plusargs("pin_delay=%d", pin_delay));
    void'($value$plusargs("read_delay=%d", read_delay));
    void'($value$plusargs("shared_tags=%d", shared_tags));
    void'($value$plusargs("tag_floor=%d", tag_floor));
    void'($value$plusargs("fua_pct=%d", fua_pct));
    void'($value$plusargs("dram_err_pct=%d", dram_err_pct));
    if ($test$plusargs("dedup_off")) mode_dedup = 0;
    if ($test$plusargs("verify")) mode_verify = 1;
    if ($test$plusargs("partial")) mode_partial = 1;
  endtask

  // Event trace
  bit trace = 0;
  always @(posedge clk) begin
    if (trace && u_dut.stage2_valid)
      $display(
          "%0d event source %0d tag %0d context tag %0d phase %0d",
          cycle,
          u_dut.event_step.source,
          u_dut.event_step.tag,
          u_dut.u_step.current.info.tag,
          u_dut.current_phase
      );
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();
    trace = $test$plusargs("trace");

    // Configuration
    glb_cfg = '0;
    glb_cfg.shared_tags = (TagW + 1)'(shared_tags);
    foreach (ns_cfg[ns]) begin
      ns_cfg[ns] = '0;
      ns_cfg[ns].tag_floor = (ns < 2) ? (TagW + 1)'(tag_floor) : '0;
    end
    clear_store();
    contents.push_back('0);
    for (int index = 1; index < int'(num_contents); index++) begin
      contents.push_back({$urandom, $urandom} | 64'h1);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    run_test();
    check_store();
    check_replay();
    $display("covers: pin_failed %0d dying %0d saturated %0d freed %0d acquire_b2b %0d",
             cover_pin_failed, cover_dying, cover_saturated, cover_freed, cover_acquire_b2b);
    $display("covers: release_acquire %0d read_overlap %0d mismatch %0d capacity %0d waited %0d",
             cover_release_acquire, cover_read_overlap, cover_mismatch, cover_capacity,
             cover_waited);
    $display("covers: delete_skipped %0d insert_b2b %0d tasks %0d cycles %0d",
             cover_delete_skipped, cover_insert_b2b, tasks.size(), cycle);
    $display("covers: classes %0d %0d %0d %0d sync %0d overtaken %0d sync_all %0d", cover_class[0],
             cover_class[1], cover_class[2], cover_class[3], cover_sync, cover_sync_overtaken,
             cover_sync_all);
    $display("covers: dram errors %p read %0d dropped_pin %0d write_fault %0d", cover_dram_error,
             cover_error_read, cover_error_dropped_pin, cover_error_write_fault);
    $display("TEST PASSED");
    $finish;
  end

endmodule
