// Sequencer of every chunk task. Server responses and the grants of the
// digest and hazard tables enter one event pipeline, one per cycle, which
// reads the task's context, decides its next step and queues the request for
// that step's server. A task never has more than one thing outstanding, so
// each queue holds at most one entry per tag and the pipeline never stalls.
module cbg_inflight
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type task_new_t = cbg_pkg::task_new_t,
    parameter type task_done_t = cbg_pkg::task_done_t,
    parameter type dma_req_t = cbg_pkg::dma_req_t,
    parameter type dma_rsp_t = cbg_pkg::dma_rsp_t,
    parameter type sha_req_t = cbg_pkg::sha_req_t,
    parameter type sha_rsp_t = cbg_pkg::sha_rsp_t,
    parameter type idx_req_t = cbg_pkg::idx_req_t,
    parameter type idx_rsp_t = cbg_pkg::idx_rsp_t,
    parameter type map_req_t = cbg_pkg::map_req_t,
    parameter type map_rsp_t = cbg_pkg::map_rsp_t,
    parameter type be_req_t = cbg_pkg::be_req_t,
    parameter type be_rsp_t = cbg_pkg::be_rsp_t,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t
) (
    input logic clk,
    input logic rst_n,
    input glb_cfg_t glb_cfg,
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    output logic [Cfg.NumNs-1:0] tag_ns_ok,
    input logic tag_alloc_valid,
    input ns_t tag_alloc_ns,
    output logic tag_alloc_ready,
    output tag_t tag_alloc_tag,
    input logic task_new_valid,
    output logic task_new_ready,
    input task_new_t task_new,
    output logic dma_req_valid,
    input logic dma_req_ready,
    output dma_req_t dma_req,
    input logic dma_rsp_valid,
    output logic dma_rsp_ready,
    input dma_rsp_t dma_rsp,
    output logic sha_req_valid,
    input logic sha_req_ready,
    output sha_req_t sha_req,
    input logic sha_rsp_valid,
    output logic sha_rsp_ready,
    input sha_rsp_t sha_rsp,
    output logic idx_req_valid,
    input logic idx_req_ready,
    output idx_req_t idx_req,
    input logic idx_rsp_valid,
    output logic idx_rsp_ready,
    // A freeing task keys the digest on its own domain
    /* verilator lint_off UNUSEDSIGNAL */
    input idx_rsp_t idx_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic map_req_valid,
    input logic map_req_ready,
    output map_req_t map_req,
    input logic map_rsp_valid,
    output logic map_rsp_ready,
    input map_rsp_t map_rsp,
    output logic be_req_valid,
    input logic be_req_ready,
    output be_req_t be_req,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input be_rsp_t be_rsp,
    output logic buf_ref_valid,
    output buf_ref_t buf_ref,
    input logic [Cfg.NumBufs-1:0] buf_nonzero,
    output logic task_done_valid,
    input logic task_done_ready,
    output task_done_t task_done,
    output logic tasks_idle,
    output stat_t stats
);

  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned IndexW = $clog2(NumTags);
  localparam int unsigned BufIndexW = $clog2(Cfg.NumBufs);
  // The digest table keys on the domain and the top 60 digest bits. A false
  // match of two digests only makes one task wait for the other.
  localparam int unsigned DigestKeyBits = 60;
  localparam int unsigned DigestKeyW = DomW + DigestKeyBits;
  localparam int unsigned ChunkKeyW = NsW + ChunkW;

  // Event sources
  typedef enum logic [2:0] {
    SrcNew    = 3'd0,
    SrcDma    = 3'd1,
    SrcSha    = 3'd2,
    SrcIdx    = 3'd3,
    SrcMap    = 3'd4,
    SrcBe     = 3'd5,
    SrcDigest = 3'd6,
    SrcHazard = 3'd7
  } source_e;
  localparam int unsigned NumSources = 8;

  // What a task waits for
  typedef enum logic [4:0] {
    PhDmaIn       = 5'd0,
    PhMergeWait   = 5'd1,
    PhMergeLookup = 5'd2,
    PhMerge       = 5'd3,
    PhSha         = 5'd4,
    PhDigest      = 5'd5,
    PhLookup      = 5'd6,
    PhPin         = 5'd7,
    PhVerify      = 5'd8,
    PhFuaFlush    = 5'd9,
    PhAlloc       = 5'd10,
    PhBeWrite     = 5'd11,
    PhUpsert      = 5'd12,
    PhSetLoc      = 5'd13,
    PhCommitWait  = 5'd14,
    PhL2pUpdate   = 5'd15,
    PhDecrement   = 5'd16,
    PhFreeRead    = 5'd17,
    PhFreeDigest  = 5'd18,
    PhFreeDelete  = 5'd19,
    PhFreePush    = 5'd20,
    PhFailWait    = 5'd21,
    PhReadWait    = 5'd22,
    PhReadLookup  = 5'd23,
    PhReadBe      = 5'd24,
    PhReadDma     = 5'd25,
    PhFlush       = 5'd26,
    PhZeroFill    = 5'd27
  } phase_e;

  // Where a task goes once a dropped block is decremented or freed
  typedef enum logic [1:0] {
    AfterFinish = 2'd0,
    AfterAlloc  = 2'd1,
    AfterFail   = 2'd2
  } after_free_e;

  // Hazard table operations
  localparam logic [1:0] HazInsert = 2'd0;
  localparam logic [1:0] HazWait = 2'd1;
  localparam logic [1:0] HazLeave = 2'd2;

  typedef struct packed {
    task_new_t        info;
    phase_e           phase;
    status_t          status;
    logic             buf_held;
    logic             owner;
    logic             waited;
    logic             indexed;
    ct_class_e        ct_class;
    map_state_e       commit_state;
    block_t           block;
    block_t           free_block;
    index_loc_t       loc;
    after_free_e      after_free;
    logic [SpanW-1:0] span_start;
  } context_t;

  typedef struct packed {
    source_e    source;
    tag_t       tag;
    logic       waited;
    status_t    status;
    logic [2:0] result;
    digest_t    digest;
    block_t     block;
    index_loc_t loc;
    l2p_entry_t entry;
    task_new_t  info;
  } seq_event_t;

  localparam int unsigned ContextW = $bits(context_t);

  // The key keeps only the top digest bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DigestKeyW-1:0] digest_key(input dom_t domain, input digest_t digest);
    return {domain, digest[DigestW-1-:DigestKeyBits]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  logic tag_alloc;
  logic tag_free;
  tag_t tag_free_tag;
  ns_t tag_free_ns;
  logic [NumTags-1:0] done_pending;
  logic [NumTags-1:0] done_pending_next;

  assign tag_alloc_ready = tag_ns_ok[tag_alloc_ns];
  assign tag_alloc = tag_alloc_valid && tag_alloc_ready;

  cbg_inflight_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .glb_cfg     (glb_cfg),
      .ns_cfg      (ns_cfg),
      .alloc       (tag_alloc),
      .alloc_ns    (tag_alloc_ns),
      .free        (tag_free),
      .free_tag    (tag_free_tag),
      .free_ns     (tag_free_ns),
      .blocked_next(done_pending_next),
      .ns_ok       (tag_ns_ok),
      .next_tag    (tag_alloc_tag),
      .idle        (tasks_idle)
  );

  // ---------------------------------------------------------------------------
  // Event arbitration
  // ---------------------------------------------------------------------------

  logic digest_grant_valid;
  logic digest_grant_ready;
  tag_t digest_grant_tag;
  logic digest_grant_waited;
  logic hazard_grant_valid;
  logic hazard_grant_ready;
  tag_t hazard_grant_tag;

  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_gnt;
  logic [2:0] source_index;
  logic event_valid;
  seq_event_t event_in;

  assign source_valid = {
    hazard_grant_valid,
    digest_grant_valid,
    be_rsp_valid,
    map_rsp_valid,
    idx_rsp_valid,
    sha_rsp_valid,
    dma_rsp_valid,
    task_new_valid
  };

  cbg_rr_arb #(
      .Requesters(NumSources)
  ) u_event_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (source_valid),
      .hold     (1'b0),
      .accept   (1'b1),
      .gnt_valid(event_valid),
      .gnt      (source_gnt),
      .gnt_index(source_index)
  );

  assign task_new_ready = source_gnt[SrcNew];
  assign dma_rsp_ready = source_gnt[SrcDma];
  assign sha_rsp_ready = source_gnt[SrcSha];
  assign idx_rsp_ready = source_gnt[SrcIdx];
  assign map_rsp_ready = source_gnt[SrcMap];
  assign be_rsp_ready = source_gnt[SrcBe];
  assign digest_grant_ready = source_gnt[SrcDigest];
  assign hazard_grant_ready = source_gnt[SrcHazard];

  always_comb begin
    event_in = '0;
    event_in.source = source_e'(source_index);
    case (source_e'(source_index))
      SrcNew: begin
        event_in.tag  = task_new.tag;
        event_in.info = task_new;
      end
      SrcDma: begin
        event_in.tag    = dma_rsp.tag;
        event_in.status = dma_rsp.status;
      end
      SrcSha: begin
        event_in.tag    = sha_rsp.tag;
        event_in.digest = sha_rsp.digest;
      end
      SrcIdx: begin
        event_in.tag    = idx_rsp.tag;
        event_in.result = 3'(idx_rsp.result);
        event_in.digest = idx_rsp.digest;
        event_in.block  = idx_rsp.block;
        event_in.loc    = idx_rsp.loc;
      end
      SrcMap: begin
        event_in.tag    = map_rsp.tag;
        event_in.result = 3'(map_rsp.result);
        event_in.entry  = map_rsp.entry;
        event_in.block  = map_rsp.block;
        event_in.loc    = map_rsp.loc;
      end
      SrcBe: begin
        event_in.tag    = be_rsp.tag;
        event_in.result = 3'(be_rsp.result);
      end
      SrcDigest: begin
        event_in.tag    = digest_grant_tag;
        event_in.waited = digest_grant_waited;
      end
      default: begin
        event_in.tag = hazard_grant_tag;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Context and digest RAMs, read two cycles ahead of the step
  // ---------------------------------------------------------------------------

  logic stage1_valid;
  logic stage2_valid;
  seq_event_t stage1_event;
  seq_event_t stage2_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= event_valid;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_event <= event_in;
    stage2_event <= stage1_event;
  end

  logic context_we;
  tag_t context_tag;
  context_t context_wdata;
  logic [ContextW-1:0] context_rdata;
  logic digest_we;
  digest_t digest_wdata;
  digest_t digest_rdata;

  cbg_ram_1r1w #(
      .Depth    (NumTags),
      .Width    (ContextW),
      .OutputReg(1'b1)
  ) u_context (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (context_we),
      .wr_addr(context_tag[IndexW-1:0]),
      .wr_data(context_wdata),
      .rd_en  (event_valid),
      .rd_addr(event_in.tag[IndexW-1:0]),
      .rd_data(context_rdata)
  );

  cbg_ram_1r1w #(
      .Depth    (NumTags),
      .Width    (DigestW),
      .OutputReg(1'b1)
  ) u_digest (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (digest_we),
      .wr_addr(context_tag[IndexW-1:0]),
      .wr_data(digest_wdata),
      .rd_en  (event_valid),
      .rd_addr(event_in.tag[IndexW-1:0]),
      .rd_data(digest_rdata)
  );

  // Cycle count for the digest-to-commit span
  logic [SpanW-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------

  seq_event_t event_step;
  context_t current;
  context_t updated;
  logic [DigestKeyW-1:0] own_key;
  logic partial;

  logic dma_push_d;
  dma_op_e dma_op_d;
  logic sha_push_d;
  logic idx_push_d;
  idx_op_e idx_op_d;
  logic map_push_d;
  map_op_e map_op_d;
  logic be_push_d;
  be_op_e be_op_d;
  sector_mask_t be_sectors_d;
  logic digest_op_d;
  logic digest_release_d;
  logic [DigestKeyW-1:0] digest_key_d;
  logic hazard_op_d;
  logic [1:0] hazard_kind_d;
  logic hazard_write_d;
  logic hazard_wait_d;
  logic done_push_d;
  logic buf_release_d;
  logic free_d;
  logic digest_we_d;
  stat_t stats_d;
  logic unexpected_d;

  // Step flags, resolved after the main case
  logic to_after_data;
  logic to_commit;
  logic to_fail;
  logic to_free_start;
  logic to_after_free;
  logic to_finish;
  logic release_buf;
  logic release_digest;
  logic send_done;

  assign event_step = stage2_event;
  assign own_key = digest_key(current.info.domain, digest_rdata);
  assign partial = current.info.sectors != '1;

  always_comb begin
    current = context_t'(context_rdata);
    if (event_step.source == SrcNew) begin
      current              = '0;
      current.info         = event_step.info;
      current.phase        = PhDmaIn;
      current.status       = StsSuccess;
      current.buf_held     = event_step.info.has_buf;
      current.ct_class     = CtNone;
      current.commit_state = MapUnmapped;
      current.after_free   = AfterFinish;
    end
  end

  always_comb begin
    updated = current;
    dma_push_d = 1'b0;
    dma_op_d = DmaToBuffer;
    sha_push_d = 1'b0;
    idx_push_d = 1'b0;
    idx_op_d = IdxLookup;
    map_push_d = 1'b0;
    map_op_d = MapL2pLookup;
    be_push_d = 1'b0;
    be_op_d = BeWrite;
    be_sectors_d = current.info.sectors;
    digest_op_d = 1'b0;
    digest_release_d = 1'b0;
    digest_key_d = own_key;
    hazard_op_d = 1'b0;
    hazard_kind_d = HazWait;
    hazard_write_d = 1'b0;
    hazard_wait_d = 1'b0;
    done_push_d = 1'b0;
    buf_release_d = 1'b0;
    free_d = 1'b0;
    digest_we_d = 1'b0;
    stats_d = '0;
    unexpected_d = 1'b0;
    to_after_data = 1'b0;
    to_commit = 1'b0;
    to_fail = 1'b0;
    to_free_start = 1'b0;
    to_after_free = 1'b0;
    to_finish = 1'b0;
    release_buf = 1'b0;
    release_digest = 1'b0;
    send_done = 1'b0;

    // Steps by response and phase
    case (event_step.source)
      SrcNew: begin
        case (current.info.kind)
          KindWrite: begin
            hazard_op_d = 1'b1;
            hazard_kind_d = HazInsert;
            hazard_write_d = 1'b1;
            dma_push_d = 1'b1;
            dma_op_d = DmaToBuffer;
            updated.phase = PhDmaIn;
          end
          KindRead: begin
            hazard_op_d   = 1'b1;
            hazard_kind_d = HazInsert;
            hazard_wait_d = 1'b1;
            updated.phase = PhReadWait;
          end
          KindZeroes, KindDealloc: begin
            if (!partial) begin
              hazard_op_d = 1'b1;
              hazard_kind_d = HazInsert;
              hazard_write_d = 1'b1;
              hazard_wait_d = 1'b1;
              updated.commit_state = (current.info.kind == KindZeroes) ? MapZero : MapUnmapped;
              updated.phase = PhCommitWait;
            end else if (current.info.kind == KindDealloc) begin
              // A deallocate leaves a partial chunk unchanged
              send_done = 1'b1;
              to_finish = 1'b1;
            end else if (current.info.has_buf) begin
              // A partial Write Zeroes is a partial write of a zero-filled buffer
              hazard_op_d = 1'b1;
              hazard_kind_d = HazInsert;
              hazard_write_d = 1'b1;
              be_push_d = 1'b1;
              be_op_d = BeZeroFill;
              updated.phase = PhZeroFill;
            end else begin
              // Without a buffer there is nothing to merge in
              updated.status = StsInternalError;
              send_done = 1'b1;
              to_finish = 1'b1;
            end
          end
          default: begin
            be_push_d = 1'b1;
            be_op_d = BeFlush;
            updated.phase = PhFlush;
          end
        endcase
      end

      SrcDma: begin
        case (current.phase)
          PhDmaIn: begin
            if (event_step.status != StsSuccess) begin
              updated.status = event_step.status;
              to_fail = 1'b1;
            end else if (partial) begin
              hazard_op_d   = 1'b1;
              hazard_kind_d = HazWait;
              updated.phase = PhMergeWait;
            end else begin
              to_after_data = 1'b1;
            end
          end
          PhReadDma: begin
            if (event_step.status != StsSuccess) updated.status = event_step.status;
            release_buf = 1'b1;
            send_done   = 1'b1;
            to_finish   = 1'b1;
          end
          default: unexpected_d = 1'b1;
        endcase
      end

      SrcSha: begin
        if (current.phase == PhSha) begin
          digest_we_d = 1'b1;
          updated.span_start = now;
          digest_op_d = 1'b1;
          digest_key_d = digest_key(current.info.domain, event_step.digest);
          updated.phase = PhDigest;
        end else begin
          unexpected_d = 1'b1;
        end
      end

      SrcDigest: begin
        case (current.phase)
          PhDigest: begin
            updated.owner = 1'b1;
            updated.waited = event_step.waited;
            idx_push_d = 1'b1;
            idx_op_d = IdxLookup;
            updated.phase = PhLookup;
          end
          PhFreeDigest: begin
            updated.owner = 1'b1;
            idx_push_d = 1'b1;
            idx_op_d = IdxDelete;
            updated.phase = PhFreeDelete;
          end
          default: unexpected_d = 1'b1;
        endcase
      end

      SrcIdx: begin
        case (current.phase)
          PhLookup: begin
            if (event_step.result == 3'(IdxHit)) begin
              updated.block = event_step.block;
              map_push_d = 1'b1;
              map_op_d = MapPin;
              updated.phase = PhPin;
            end else begin
              updated.indexed = 1'b1;
              map_push_d = 1'b1;
              map_op_d = MapAlloc;
              updated.phase = PhAlloc;
            end
          end
          PhUpsert: begin
            if (event_step.result == 3'(IdxDone)) begin
              updated.loc = event_step.loc;
              map_push_d = 1'b1;
              map_op_d = MapSetLoc;
              updated.phase = PhSetLoc;
            end else begin
              release_digest = 1'b1;
              to_commit = 1'b1;
            end
          end
          PhFreeRead: begin
            // Only an entry that still names the block is deleted
            if ((event_step.result == 3'(IdxDone)) && (event_step.block == current.free_block)) begin
              digest_we_d   = 1'b1;
              digest_op_d   = 1'b1;
              digest_key_d  = digest_key(current.info.domain, event_step.digest);
              updated.phase = PhFreeDigest;
            end else begin
              map_push_d = 1'b1;
              map_op_d = MapPush;
              updated.phase = PhFreePush;
            end
          end
          PhFreeDelete: begin
            release_digest = 1'b1;
            map_push_d = 1'b1;
            map_op_d = MapPush;
            updated.phase = PhFreePush;
          end
          default: unexpected_d = 1'b1;
        endcase
      end

      SrcMap: begin
        case (current.phase)
          PhPin: begin
            if (event_step.result == 3'(MapOk)) begin
              release_digest = 1'b1;
              updated.ct_class = current.waited ? CtDupWaited : CtDuplicate;
              updated.commit_state = MapBlock;
              if (current.info.verify) begin
                be_push_d = 1'b1;
                be_op_d = BeVerify;
                updated.phase = PhVerify;
              end else begin
                release_buf = 1'b1;
                if (current.info.fua) begin
                  be_push_d = 1'b1;
                  be_op_d = BeFlush;
                  updated.phase = PhFuaFlush;
                end else begin
                  to_commit = 1'b1;
                end
              end
            end else begin
              stats_d.pin_failed = 1'b1;
              updated.indexed = 1'b1;
              map_push_d = 1'b1;
              map_op_d = MapAlloc;
              updated.phase = PhAlloc;
            end
          end
          PhAlloc: begin
            if (event_step.result == 3'(MapOk)) begin
              updated.block = event_step.block;
              updated.commit_state = MapBlock;
              updated.ct_class = current.info.dedup ? CtUnique : CtNone;
              be_push_d = 1'b1;
              be_op_d = BeWrite;
              updated.phase = PhBeWrite;
            end else begin
              stats_d.capacity_exceeded = 1'b1;
              updated.status = StsCapacityExceeded;
              to_fail = 1'b1;
            end
          end
          PhSetLoc: begin
            release_digest = 1'b1;
            to_commit = 1'b1;
          end
          PhL2pUpdate: begin
            hazard_op_d = 1'b1;
            hazard_kind_d = HazLeave;
            send_done = 1'b1;
            if (current.info.kind == KindWrite) begin
              stats_d.chunk_zero = current.commit_state == MapZero;
              stats_d.chunk_duplicate = (current.commit_state == MapBlock) &&
                  ((current.ct_class == CtDuplicate) || (current.ct_class == CtDupWaited));
              stats_d.chunk_unique = (current.commit_state == MapBlock) &&
                  ((current.ct_class == CtUnique) || (current.ct_class == CtNone));
            end
            if (event_step.entry.state == MapBlock) begin
              updated.free_block = event_step.entry.block;
              updated.after_free = AfterFinish;
              map_push_d = 1'b1;
              map_op_d = MapDecrement;
              updated.phase = PhDecrement;
            end else begin
              to_finish = 1'b1;
            end
          end
          PhDecrement: begin
            if (event_step.result == 3'(MapReachedZero)) begin
              updated.loc   = event_step.loc;
              to_free_start = 1'b1;
            end else begin
              to_after_free = 1'b1;
            end
          end
          PhFreePush: begin
            stats_d.block_freed = 1'b1;
            to_after_free = 1'b1;
          end
          PhReadLookup: begin
            if (event_step.entry.state == MapBlock) begin
              updated.block = event_step.entry.block;
              be_push_d = 1'b1;
              be_op_d = BeRead;
              be_sectors_d = '1;
              updated.phase = PhReadBe;
            end else begin
              hazard_op_d = 1'b1;
              hazard_kind_d = HazLeave;
              release_buf = 1'b1;
              dma_push_d = 1'b1;
              dma_op_d = DmaZeroHost;
              updated.phase = PhReadDma;
            end
          end
          PhMergeLookup: begin
            be_push_d = 1'b1;
            be_sectors_d = ~current.info.sectors;
            if (event_step.entry.state == MapBlock) begin
              updated.block = event_step.entry.block;
              be_op_d = BeRead;
            end else begin
              be_op_d = BeZeroFill;
            end
            updated.phase = PhMerge;
          end
          default: unexpected_d = 1'b1;
        endcase
      end

      SrcBe: begin
        case (current.phase)
          PhVerify: begin
            if (event_step.result == 3'(BeOk)) begin
              release_buf = 1'b1;
              if (current.info.fua) begin
                be_push_d = 1'b1;
                be_op_d = BeFlush;
                updated.phase = PhFuaFlush;
              end else begin
                to_commit = 1'b1;
              end
            end else begin
              // Drop the pin and store the chunk as a new block with no index entry
              stats_d.verify_mismatch = 1'b1;
              updated.ct_class = CtUnique;
              updated.indexed = 1'b0;
              updated.free_block = current.block;
              updated.after_free = AfterAlloc;
              map_push_d = 1'b1;
              map_op_d = MapDecrement;
              updated.phase = PhDecrement;
            end
          end
          PhFuaFlush: begin
            if (event_step.result != 3'(BeOk)) updated.status = StsWriteFault;
            to_commit = 1'b1;
          end
          PhBeWrite: begin
            release_buf = 1'b1;
            if (event_step.result != 3'(BeOk)) begin
              // The new block goes back to the ring through its decrement to zero
              updated.status = StsWriteFault;
              release_digest = current.owner;
              updated.free_block = current.block;
              updated.after_free = AfterFail;
              map_push_d = 1'b1;
              map_op_d = MapDecrement;
              updated.phase = PhDecrement;
            end else if (current.indexed) begin
              idx_push_d = 1'b1;
              idx_op_d = IdxUpsert;
              updated.phase = PhUpsert;
            end else begin
              to_commit = 1'b1;
            end
          end
          PhZeroFill: begin
            hazard_op_d   = 1'b1;
            hazard_kind_d = HazWait;
            updated.phase = PhMergeWait;
          end
          PhMerge: begin
            if (event_step.result != 3'(BeOk)) begin
              updated.status = StsUnrecoveredRead;
              to_fail = 1'b1;
            end else begin
              to_after_data = 1'b1;
            end
          end
          PhReadBe: begin
            hazard_op_d   = 1'b1;
            hazard_kind_d = HazLeave;
            if (event_step.result != 3'(BeOk)) begin
              updated.status = StsUnrecoveredRead;
              release_buf = 1'b1;
              send_done = 1'b1;
              to_finish = 1'b1;
            end else begin
              dma_push_d = 1'b1;
              dma_op_d = DmaToHost;
              updated.phase = PhReadDma;
            end
          end
          PhFlush: begin
            if (event_step.result != 3'(BeOk)) updated.status = StsWriteFault;
            send_done = 1'b1;
            to_finish = 1'b1;
          end
          default: unexpected_d = 1'b1;
        endcase
      end

      default: begin
        case (current.phase)
          PhCommitWait: begin
            map_push_d = 1'b1;
            map_op_d = MapL2pUpdate;
            updated.phase = PhL2pUpdate;
          end
          PhFailWait: begin
            hazard_op_d = 1'b1;
            hazard_kind_d = HazLeave;
            send_done = 1'b1;
            to_finish = 1'b1;
          end
          PhReadWait, PhMergeWait: begin
            map_push_d = 1'b1;
            map_op_d = MapL2pLookup;
            updated.phase = (current.phase == PhReadWait) ? PhReadLookup : PhMergeLookup;
          end
          default: unexpected_d = 1'b1;
        endcase
      end
    endcase

    // Zero check, then hash or allocate
    if (to_after_data) begin
      if (!buf_nonzero[current.info.buf_id[BufIndexW-1:0]]) begin
        release_buf = 1'b1;
        updated.commit_state = MapZero;
        updated.ct_class = CtNone;
        to_commit = 1'b1;
      end else if (current.info.dedup) begin
        sha_push_d = 1'b1;
        updated.phase = PhSha;
      end else begin
        map_push_d = 1'b1;
        map_op_d = MapAlloc;
        updated.phase = PhAlloc;
      end
    end

    // Free steps of a block whose count reached zero
    if (to_free_start) begin
      if (updated.loc.kind != LocNone) begin
        idx_push_d = 1'b1;
        idx_op_d = IdxReadLoc;
        updated.phase = PhFreeRead;
      end else begin
        map_push_d = 1'b1;
        map_op_d = MapPush;
        updated.phase = PhFreePush;
      end
    end

    if (to_after_free) begin
      case (current.after_free)
        AfterAlloc: begin
          map_push_d = 1'b1;
          map_op_d = MapAlloc;
          updated.phase = PhAlloc;
        end
        AfterFail: begin
          hazard_op_d   = 1'b1;
          hazard_kind_d = HazWait;
          updated.phase = PhFailWait;
        end
        default: to_finish = 1'b1;
      endcase
    end

    // Errors leave the chain in their turn, without an L2P write
    if (to_fail) begin
      release_buf = 1'b1;
      release_digest = current.owner;
      hazard_op_d = 1'b1;
      hazard_kind_d = HazWait;
      updated.ct_class = CtNone;
      updated.phase = PhFailWait;
    end

    if (to_commit) begin
      hazard_op_d   = 1'b1;
      hazard_kind_d = HazWait;
      updated.phase = PhCommitWait;
    end

    if (release_buf && current.buf_held) begin
      buf_release_d = 1'b1;
      updated.buf_held = 1'b0;
    end

    if (release_digest) begin
      digest_op_d = 1'b1;
      digest_release_d = 1'b1;
      digest_key_d = own_key;
      updated.owner = 1'b0;
    end

    done_push_d = send_done;
    free_d = to_finish;
  end

  // ---------------------------------------------------------------------------
  // Step results, one cycle later
  // ---------------------------------------------------------------------------

  logic stage3_valid;
  context_t stage3_context;
  phase_e stage3_phase;
  tag_t stage3_event_tag;
  logic stage3_new;
  logic [SpanW-1:0] stage3_now;
  logic dma_push;
  dma_op_e dma_op;
  logic sha_push;
  logic idx_push;
  idx_op_e idx_op;
  logic map_push;
  map_op_e map_op;
  logic be_push;
  be_op_e be_op;
  sector_mask_t be_sectors;
  logic digest_op;
  logic digest_release;
  logic [DigestKeyW-1:0] digest_op_key;
  logic hazard_op;
  logic [1:0] hazard_kind;
  logic hazard_write;
  logic hazard_wait;
  logic done_push;
  logic buf_release;
  logic free_tag;
  logic unexpected;
  digest_t stage3_digest;
  digest_t event_digest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
      dma_push     <= 1'b0;
      sha_push     <= 1'b0;
      idx_push     <= 1'b0;
      map_push     <= 1'b0;
      be_push      <= 1'b0;
      digest_op    <= 1'b0;
      hazard_op    <= 1'b0;
      done_push    <= 1'b0;
      buf_release  <= 1'b0;
      free_tag     <= 1'b0;
      digest_we    <= 1'b0;
      unexpected   <= 1'b0;
      stats        <= '0;
    end else begin
      stage3_valid <= stage2_valid;
      dma_push     <= stage2_valid && dma_push_d;
      sha_push     <= stage2_valid && sha_push_d;
      idx_push     <= stage2_valid && idx_push_d;
      map_push     <= stage2_valid && map_push_d;
      be_push      <= stage2_valid && be_push_d;
      digest_op    <= stage2_valid && digest_op_d;
      hazard_op    <= stage2_valid && hazard_op_d;
      done_push    <= stage2_valid && done_push_d;
      buf_release  <= stage2_valid && buf_release_d;
      free_tag     <= stage2_valid && free_d;
      digest_we    <= stage2_valid && digest_we_d;
      unexpected   <= stage2_valid && unexpected_d;
      stats        <= stage2_valid ? stats_d : '0;
    end
  end

  always_ff @(posedge clk) begin
    stage3_context   <= updated;
    stage3_phase     <= current.phase;
    stage3_event_tag <= event_step.tag;
    stage3_new       <= event_step.source == SrcNew;
    stage3_now       <= now;
    stage3_digest    <= digest_rdata;
    event_digest     <= stage2_event.digest;
    dma_op           <= dma_op_d;
    idx_op           <= idx_op_d;
    map_op           <= map_op_d;
    be_op            <= be_op_d;
    be_sectors       <= be_sectors_d;
    digest_release   <= digest_release_d;
    digest_op_key    <= digest_key_d;
    hazard_kind      <= hazard_kind_d;
    hazard_write     <= hazard_write_d;
    hazard_wait      <= hazard_wait_d;
  end

  assign context_we = stage3_valid;
  assign context_tag = stage3_context.info.tag;
  assign context_wdata = stage3_context;
  assign digest_wdata = event_digest;

  // Requests, rebuilt from the context as it stands after the step
  dma_req_t dma_entry;
  sha_req_t sha_entry;
  idx_req_t idx_entry;
  map_req_t map_entry;
  be_req_t be_entry;
  task_done_t done_entry;

  always_comb begin
    dma_entry = '0;
    dma_entry.tag = context_tag;
    dma_entry.op = dma_op;
    dma_entry.buf_id = stage3_context.info.buf_id;

    sha_entry = '0;
    sha_entry.tag = context_tag;
    sha_entry.buf_id = stage3_context.info.buf_id;
    sha_entry.ns = stage3_context.info.ns;
    sha_entry.domain = stage3_context.info.domain;

    idx_entry = '0;
    idx_entry.tag = context_tag;
    idx_entry.op = idx_op;
    idx_entry.domain = stage3_context.info.domain;
    idx_entry.digest = stage3_digest;
    idx_entry.block = (idx_op == IdxDelete) ? stage3_context.free_block : stage3_context.block;
    idx_entry.loc = stage3_context.loc;

    map_entry = '0;
    map_entry.tag = context_tag;
    map_entry.op = map_op;
    map_entry.ns = stage3_context.info.ns;
    map_entry.domain = stage3_context.info.domain;
    map_entry.chunk = stage3_context.info.chunk;
    map_entry.entry.state = stage3_context.commit_state;
    map_entry.entry.block = (stage3_context.commit_state == MapBlock) ? stage3_context.block : '0;
    map_entry.block = ((map_op == MapDecrement) || (map_op == MapPush)) ?
        stage3_context.free_block : stage3_context.block;
    map_entry.loc = stage3_context.loc;

    be_entry = '0;
    be_entry.tag = context_tag;
    be_entry.op = be_op;
    be_entry.block = stage3_context.block;
    be_entry.buf_id = stage3_context.info.buf_id;
    be_entry.ns = stage3_context.info.ns;
    be_entry.domain = stage3_context.info.domain;
    be_entry.fua = stage3_context.info.fua;
    be_entry.sectors = be_sectors;

    done_entry = '0;
    done_entry.slot = stage3_context.info.slot;
    done_entry.tag = context_tag;
    done_entry.status = stage3_context.status;
    done_entry.const_time = stage3_context.info.const_time;
    done_entry.domain = stage3_context.info.domain;
    done_entry.ct_class = (stage3_context.status == StsSuccess) ? stage3_context.ct_class : CtNone;
    done_entry.span = (done_entry.ct_class == CtNone) ? '0 : stage3_now - stage3_context.span_start;
  end

  // ---------------------------------------------------------------------------
  // Server queues, one entry per tag at most
  // ---------------------------------------------------------------------------

  localparam int unsigned QueueCountW = $clog2(NumTags + 1);

  logic dma_queue_ready;
  logic sha_queue_ready;
  logic idx_queue_ready;
  logic map_queue_ready;
  logic be_queue_ready;
  logic done_queue_ready;
  logic [QueueCountW-1:0] dma_queue_count;
  logic [QueueCountW-1:0] sha_queue_count;
  logic [QueueCountW-1:0] idx_queue_count;
  logic [QueueCountW-1:0] map_queue_count;
  logic [QueueCountW-1:0] be_queue_count;
  logic [QueueCountW-1:0] done_queue_count;

  cbg_fifo #(
      .payload_t(dma_req_t),
      .Depth    (NumTags)
  ) u_dma_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_push),
      .in_ready (dma_queue_ready),
      .in_data  (dma_entry),
      .out_valid(dma_req_valid),
      .out_ready(dma_req_ready),
      .out_data (dma_req),
      .count    (dma_queue_count)
  );

  cbg_fifo #(
      .payload_t(sha_req_t),
      .Depth    (NumTags)
  ) u_sha_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sha_push),
      .in_ready (sha_queue_ready),
      .in_data  (sha_entry),
      .out_valid(sha_req_valid),
      .out_ready(sha_req_ready),
      .out_data (sha_req),
      .count    (sha_queue_count)
  );

  cbg_fifo #(
      .payload_t(idx_req_t),
      .Depth    (NumTags)
  ) u_idx_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (idx_push),
      .in_ready (idx_queue_ready),
      .in_data  (idx_entry),
      .out_valid(idx_req_valid),
      .out_ready(idx_req_ready),
      .out_data (idx_req),
      .count    (idx_queue_count)
  );

  cbg_fifo #(
      .payload_t(map_req_t),
      .Depth    (NumTags)
  ) u_map_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (map_push),
      .in_ready (map_queue_ready),
      .in_data  (map_entry),
      .out_valid(map_req_valid),
      .out_ready(map_req_ready),
      .out_data (map_req),
      .count    (map_queue_count)
  );

  cbg_fifo #(
      .payload_t(be_req_t),
      .Depth    (NumTags)
  ) u_be_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (be_push),
      .in_ready (be_queue_ready),
      .in_data  (be_entry),
      .out_valid(be_req_valid),
      .out_ready(be_req_ready),
      .out_data (be_req),
      .count    (be_queue_count)
  );

  cbg_fifo #(
      .payload_t(task_done_t),
      .Depth    (NumTags)
  ) u_done_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_queue_ready),
      .in_data  (done_entry),
      .out_valid(task_done_valid),
      .out_ready(task_done_ready),
      .out_data (task_done),
      .count    (done_queue_count)
  );

  // A tag whose result is still queued is not handed out again, so the result
  // queue never holds two entries of one tag.
  always_comb begin
    done_pending_next = done_pending;
    if (task_done_valid && task_done_ready) done_pending_next[task_done.tag[IndexW-1:0]] = 1'b0;
    if (done_push) done_pending_next[context_tag[IndexW-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_pending <= '0;
    else done_pending <= done_pending_next;
  end

  // ---------------------------------------------------------------------------
  // Key tables
  // ---------------------------------------------------------------------------

  cbg_inflight_digest #(
      .NumTags(NumTags),
      .KeyW   (DigestKeyW)
  ) u_digest_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (digest_op),
      .op_release  (digest_release),
      .op_tag      (context_tag),
      .op_key      (digest_op_key),
      .grant_valid (digest_grant_valid),
      .grant_ready (digest_grant_ready),
      .grant_tag   (digest_grant_tag),
      .grant_waited(digest_grant_waited)
  );

  cbg_inflight_hazard #(
      .NumTags(NumTags),
      .KeyW   (ChunkKeyW)
  ) u_hazard_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (hazard_op),
      .op_kind    (hazard_kind),
      .op_tag     (context_tag),
      .op_key     ({stage3_context.info.ns, stage3_context.info.chunk}),
      .op_write   (hazard_write),
      .op_wait    (hazard_wait),
      .grant_valid(hazard_grant_valid),
      .grant_ready(hazard_grant_ready),
      .grant_tag  (hazard_grant_tag)
  );

  // ---------------------------------------------------------------------------
  // Buffer release and tag free
  // ---------------------------------------------------------------------------

  assign buf_ref_valid = buf_release;

  always_comb begin
    buf_ref = '0;
    buf_ref.buf_id = stage3_context.info.buf_id;
    buf_ref.op = BufRelease;
  end

  assign tag_free = free_tag;
  assign tag_free_tag = context_tag;
  assign tag_free_ns = stage3_context.info.ns;

`ifndef SYNTHESIS
  // Queues never fill
  assert property (@(posedge clk) disable iff (!rst_n) dma_push |-> dma_queue_ready)
  else $error("DMA request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) sha_push |-> sha_queue_ready)
  else $error("SHA request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) idx_push |-> idx_queue_ready)
  else $error("index request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) map_push |-> map_queue_ready)
  else $error("map request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) be_push |-> be_queue_ready)
  else $error("back-end request queue full");
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_queue_ready)
  else $error("result queue full");
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(dma_queue_count) + 32'(sha_queue_count) + 32'(idx_queue_count) +
                   32'(map_queue_count) + 32'(be_queue_count) <= NumTags)
  else $error("more requests queued than tags");

  // One request per step
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {dma_push, sha_push, idx_push, map_push, be_push}
  ))
  else $error("two server requests from one step");

  // Every response matches the step its task waits for
  assert property (@(posedge clk) disable iff (!rst_n) !unexpected)
  else $error("tag %0d got an event it did not wait for in phase %0d", context_tag, stage3_phase);

  // The context read belongs to the event's task
  assert property (@(posedge clk) disable iff (!rst_n) stage3_valid && !stage3_new |->
                   stage3_event_tag == context_tag)
  else $error("context of tag %0d read for an event of tag %0d", context_tag, stage3_event_tag);
  assert property (@(posedge clk) disable iff (!rst_n) (done_queue_count != '0) |->
                   (done_pending != '0))
  else $error("queued result without a pending tag");

  // Nothing is held when a tag is freed
  assert property (@(posedge clk) disable iff (!rst_n) free_tag |->
                   !stage3_context.buf_held && !stage3_context.owner)
  else $error("tag %0d freed while holding a buffer or a digest", context_tag);

  // Task creation and results
  assert property (@(posedge clk) disable iff (!rst_n) tag_alloc_valid && !tag_alloc_ready |=>
                   tag_alloc_valid)
  else $error("tag request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) task_new_valid && !task_new_ready |=>
                   task_new_valid && $stable(
      task_new
  ))
  else $error("task_new changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) task_done_valid && !task_done_ready |=>
                   task_done_valid && $stable(
      task_done
  ))
  else $error("task_done changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) done_push |->
                   !done_pending[context_tag[IndexW-1:0]])
  else $error("second result of tag %0d", context_tag);
`endif

endmodule
