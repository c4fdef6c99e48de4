// Types shared by the modules of the sequencer
package cbg_inflight_pkg;
  import cbg_pkg::*;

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
    PhZeroFill    = 5'd27,
    PhL2pSync     = 5'd28,
    PhSyncAll     = 5'd29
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
    logic             drop_old;
    ct_class_e        ct_class;
    map_state_e       commit_state;
    block_t           block;
    block_t           free_block;
    index_loc_t       loc;
    after_free_e      after_free;
    logic [SpanW-1:0] span_start;
    logic [SpanW-1:0] commit_time;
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

  // Decisions of one step, applied in the next stage
  typedef struct packed {
    logic                  dma_push;
    dma_op_e               dma_op;
    logic                  sha_push;
    logic                  idx_push;
    idx_op_e               idx_op;
    logic                  map_push;
    map_op_e               map_op;
    logic                  be_push;
    be_op_e                be_op;
    sector_mask_t          be_sectors;
    logic                  digest_op;
    logic                  digest_release;
    logic [DigestKeyW-1:0] digest_key;
    logic                  digest_we;
    logic                  hazard_op;
    logic [1:0]            hazard_kind;
    logic                  hazard_write;
    logic                  hazard_wait;
    logic                  done_push;
    logic                  buf_release;
    logic                  free;
    stat_t                 stats;
    logic                  unexpected;
  } step_t;

  // The key keeps only the top digest bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DigestKeyW-1:0] digest_key(input dom_t domain, input digest_t digest);
    return {domain, digest[DigestW-1-:DigestKeyBits]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
