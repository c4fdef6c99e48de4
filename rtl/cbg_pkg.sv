// Coburg-NVMe shared configuration, NVMe formats and inter-unit messages

package cbg_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned NumEngines;
    int unsigned NumBufs;
    int unsigned NumTags;
    int unsigned NumSlots;
    int unsigned NumQueues;
    int unsigned NumNs;
    int unsigned NumDomains;
    int unsigned CacheBytes;
    int unsigned CacheWays;
    int unsigned NumMshrs;
    int unsigned HostReads;
    int unsigned HostReadBeats;
    int unsigned OverflowEntries;
    int unsigned MaxBurst;
    int unsigned AdminSlots;
    int unsigned DramIdW;
    int unsigned Sgl;
    int unsigned NumLz4;
    int unsigned NumLz4Dec;
  } cbg_cfg_t;

  localparam cbg_cfg_t CbgCfgFull = '{
      NumEngines: 24,
      NumBufs: 256,
      NumTags: 256,
      NumSlots: 1024,
      NumQueues: 129,
      NumNs: 32,
      NumDomains: 16,
      CacheBytes: 262144,
      CacheWays: 8,
      NumMshrs: 32,
      HostReads: 64,
      HostReadBeats: 1024,
      OverflowEntries: 64,
      MaxBurst: 8,
      AdminSlots: 8,
      DramIdW: 6,
      Sgl: 1,
      NumLz4: 24,
      NumLz4Dec: 8
  };

  localparam cbg_cfg_t CbgCfgLayout = '{
      NumEngines: 4,
      NumBufs: 32,
      NumTags: 64,
      NumSlots: 1024,
      NumQueues: 129,
      NumNs: 32,
      NumDomains: 16,
      CacheBytes: 32768,
      CacheWays: 8,
      NumMshrs: 32,
      HostReads: 64,
      HostReadBeats: 1024,
      OverflowEntries: 64,
      MaxBurst: 8,
      AdminSlots: 8,
      DramIdW: 6,
      Sgl: 1,
      NumLz4: 4,
      NumLz4Dec: 2
  };

  // Field widths are fixed at the full configuration's sizes so that every
  // message has one layout; a smaller configuration leaves the top values unused.
  localparam int unsigned TagW = 8;
  localparam int unsigned BufW = 8;
  localparam int unsigned SlotW = 10;
  localparam int unsigned QidW = 8;
  localparam int unsigned NsW = 5;
  localparam int unsigned DomW = 4;
  localparam int unsigned BlockW = 40;
  localparam int unsigned ChunkW = 40;
  localparam int unsigned DigestW = 256;
  localparam int unsigned LineW = 512;
  localparam int unsigned LineBytes = LineW / 8;
  localparam int unsigned LinesPerChunk = 64;
  localparam int unsigned LineIdxW = 6;
  localparam int unsigned SectorsPerChunk = 8;
  localparam int unsigned DramAddrW = 40;
  localparam int unsigned DramDataW = 256;
  localparam int unsigned HostAddrW = 64;
  localparam int unsigned HostIdW = 8;
  localparam int unsigned StatusW = 11;
  localparam int unsigned CountW = 32;
  localparam int unsigned SpanW = 20;
  localparam int unsigned VectorW = 11;
  localparam int unsigned QSizeW = 16;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [BufW-1:0] buf_id_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [QidW-1:0] qid_t;
  typedef logic [NsW-1:0] ns_t;
  typedef logic [DomW-1:0] dom_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [ChunkW-1:0] chunk_t;
  typedef logic [DigestW-1:0] digest_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [LineIdxW-1:0] line_idx_t;
  typedef logic [SectorsPerChunk-1:0] sector_mask_t;
  typedef logic [DramAddrW-1:0] dram_addr_t;
  typedef logic [HostAddrW-1:0] host_addr_t;
  typedef logic [QSizeW-1:0] qptr_t;

  // ---------------------------------------------------------------------------
  // NVMe 2.0 formats
  // ---------------------------------------------------------------------------

  // Opcodes of the NVM command set
  localparam logic [7:0] OpcFlush = 8'h00;
  localparam logic [7:0] OpcWrite = 8'h01;
  localparam logic [7:0] OpcRead = 8'h02;
  localparam logic [7:0] OpcWriteZeroes = 8'h08;
  localparam logic [7:0] OpcDsm = 8'h09;

  // Status is {SCT[2:0], SC[7:0]}
  typedef logic [StatusW-1:0] status_t;
  localparam status_t StsSuccess = {3'd0, 8'h00};
  localparam status_t StsInvalidOpcode = {3'd0, 8'h01};
  localparam status_t StsInvalidField = {3'd0, 8'h02};
  localparam status_t StsDataTransferError = {3'd0, 8'h04};
  localparam status_t StsInternalError = {3'd0, 8'h06};
  localparam status_t StsInvalidNamespace = {3'd0, 8'h0B};
  localparam status_t StsInvalidPrpOffset = {3'd0, 8'h13};
  localparam status_t StsLbaOutOfRange = {3'd0, 8'h80};
  localparam status_t StsCapacityExceeded = {3'd0, 8'h81};
  localparam status_t StsNamespaceNotReady = {3'd0, 8'h82};
  localparam status_t StsInvalidSglSegment = {3'd0, 8'h0D};
  localparam status_t StsInvalidSglCount = {3'd0, 8'h0E};
  localparam status_t StsDataSglLength = {3'd0, 8'h0F};
  localparam status_t StsSglTypeInvalid = {3'd0, 8'h11};
  localparam status_t StsSglGranularity = {3'd0, 8'h1E};
  localparam status_t StsWriteFault = {3'd2, 8'h80};
  localparam status_t StsUnrecoveredRead = {3'd2, 8'h81};

  // Submission queue entry, dword 0 in the low bits as it sits in host memory
  typedef struct packed {
    logic [31:0] cdw15;
    logic [31:0] cdw14;
    logic [31:0] cdw13;
    logic [31:0] cdw12;
    logic [31:0] cdw11;
    logic [31:0] cdw10;
    logic [63:0] prp2;
    logic [63:0] prp1;
    logic [63:0] mptr;
    logic [31:0] cdw3;
    logic [31:0] cdw2;
    logic [31:0] nsid;
    logic [15:0] cid;
    logic [1:0]  psdt;
    logic [3:0]  cdw0_rsvd;
    logic [1:0]  fuse;
    logic [7:0]  opcode;
  } sqe_t;

  // SGL descriptor as it sits in host memory, byte 0 in the low bits
  localparam logic [3:0] SglDataBlock = 4'h0;
  localparam logic [3:0] SglBitBucket = 4'h1;
  localparam logic [3:0] SglSegment = 4'h2;
  localparam logic [3:0] SglLastSegment = 4'h3;
  localparam logic [3:0] SglSubAddress = 4'h0;

  typedef struct packed {
    logic [3:0]  sgl_type;
    logic [3:0]  subtype;
    logic [23:0] reserved;
    logic [31:0] length;
    host_addr_t  addr;
  } sgl_desc_t;

  // Completion queue entry, dword 0 in the low bits
  typedef struct packed {
    logic        dnr;
    logic        more;
    logic [1:0]  crd;
    logic [2:0]  sct;
    logic [7:0]  sc;
    logic        phase;
    logic [15:0] cid;
    logic [15:0] sqid;
    logic [15:0] sqhd;
    logic [31:0] dw1;
    logic [31:0] dw0;
  } cqe_t;

  // ---------------------------------------------------------------------------
  // Run-time configuration tables driven by cbg_qos
  // ---------------------------------------------------------------------------

  typedef enum logic {
    LbaFmt512 = 1'b0,
    LbaFmt4k  = 1'b1
  } lba_fmt_e;

  typedef struct packed {
    logic             enabled;
    lba_fmt_e         lba_fmt;
    dom_t             domain;
    logic             dedup;
    logic             verify;
    logic             const_time;
    logic [47:0]      size_lbas;
    dram_addr_t       l2p_base;
    logic [SlotW-1:0] slot_floor;
    logic [SlotW-1:0] slot_cap;
    logic [TagW:0]    tag_floor;
    logic [BufW:0]    buf_floor;
    logic [7:0]       dispatch_weight;
    logic [7:0]       sha_weight;
    logic [7:0]       backend_weight;
  } ns_cfg_t;

  typedef struct packed {
    logic [7:0]       sha_weight;
    logic [7:0]       backend_weight;
    logic [7:0]       backend_credits;
    logic [7:0]       way_mask;
    logic [5:0]       mshr_cap;
    logic [SpanW-1:0] ct_seed_unique;
    logic [SpanW-1:0] ct_seed_dup;
    logic [SpanW-1:0] ct_seed_waited;
    logic [TagW:0]    ct_share;
  } dom_cfg_t;

  typedef enum logic {
    ArbRoundRobin = 1'b0,
    ArbWeighted   = 1'b1
  } arb_mode_e;

  typedef struct packed {
    logic             enable;
    logic             stop_fetch;
    arb_mode_e        arb_mode;
    logic [2:0]       arb_burst_log2;
    logic [7:0]       wrr_high;
    logic [7:0]       wrr_medium;
    logic [7:0]       wrr_low;
    logic [3:0]       mdts_log2;
    dram_addr_t       index_base;
    logic [4:0]       index_log2_buckets;
    dram_addr_t       blk_table_base;
    block_t           blk_count;
    dram_addr_t       ring_base;
    block_t           ring_entries;
    logic [SlotW-1:0] admin_reserve;
    logic [SlotW-1:0] shared_slots;
    logic [TagW:0]    shared_tags;
    logic [BufW:0]    shared_bufs;
  } glb_cfg_t;

  // Table writes broadcast by cbg_qos to the units that own large tables
  typedef enum logic [3:0] {
    TblSq       = 4'd0,
    TblCq       = 4'd1,
    TblMidstate = 4'd2,
    TblOverflow = 4'd3
  } tbl_id_e;

  typedef struct packed {
    tbl_id_e     table_id;
    logic [7:0]  index;
    logic [3:0]  word;
    logic [31:0] data;
  } tbl_wr_t;

  // SQ table entry as assembled from table words 0..3
  typedef enum logic [1:0] {
    PrioUrgent = 2'd0,
    PrioHigh   = 2'd1,
    PrioMedium = 2'd2,
    PrioLow    = 2'd3
  } sq_prio_e;

  typedef struct packed {
    logic       enabled;
    logic       stopped;
    sq_prio_e   prio;
    qid_t       cqid;
    qptr_t      size;
    host_addr_t base;
  } sq_entry_t;

  typedef struct packed {
    logic               enabled;
    logic               irq_enabled;
    logic [VectorW-1:0] vector;
    logic [7:0]         coalesce_count;
    logic [7:0]         coalesce_time;
    qptr_t              size;
    host_addr_t         base;
  } cq_entry_t;

  // ---------------------------------------------------------------------------
  // Host DMA AXI4 channels (64-byte beats, INCR bursts)
  // ---------------------------------------------------------------------------

  typedef logic [HostIdW-1:0] haxi_id_t;

  typedef struct packed {
    haxi_id_t   id;
    host_addr_t addr;
    logic [7:0] len;
  } haxi_ar_t;

  typedef struct packed {
    haxi_id_t   id;
    line_t      data;
    logic [1:0] resp;
    logic       last;
  } haxi_r_t;

  typedef struct packed {
    haxi_id_t   id;
    host_addr_t addr;
    logic [7:0] len;
  } haxi_aw_t;

  typedef struct packed {
    line_t                data;
    logic [LineBytes-1:0] strb;
    logic                 last;
  } haxi_w_t;

  typedef struct packed {
    haxi_id_t   id;
    logic [1:0] resp;
  } haxi_b_t;

  // ---------------------------------------------------------------------------
  // Front end: fetch, dispatch, completion accounting
  // ---------------------------------------------------------------------------

  // Doorbell write decoded from BAR0
  typedef struct packed {
    qid_t  qid;
    qptr_t value;
  } doorbell_t;

  // Task kinds
  typedef enum logic [2:0] {
    KindWrite   = 3'd0,
    KindRead    = 3'd1,
    KindFlush   = 3'd2,
    KindZeroes  = 3'd3,
    KindDealloc = 3'd4
  } task_kind_e;

  // Command dispatched from cbg_sq_fetch to cbg_prp_dma
  typedef struct packed {
    slot_t       slot;
    qid_t        sqid;
    logic [15:0] cid;
    task_kind_e  kind;
    ns_t         ns;
    dom_t        domain;
    lba_fmt_e    lba_fmt;
    logic        dedup;
    logic        verify;
    logic        const_time;
    logic        fua;
    logic        deallocate;
    logic        sgl;
    logic [63:0] slba;
    logic [15:0] nlb;
    logic [7:0]  dsm_ranges;
    host_addr_t  prp1;
    host_addr_t  prp2;
  } cmd_t;

  // New command slot reported to cbg_cq_post; immediate carries a status with no task
  typedef struct packed {
    slot_t       slot;
    qid_t        sqid;
    qid_t        cqid;
    logic [15:0] cid;
    logic        admin;
    logic        immediate;
    status_t     status;
  } cmd_open_t;

  // Number of tasks cbg_prp_dma created for a command, with any error found while splitting
  typedef struct packed {
    slot_t       slot;
    logic [31:0] task_count;
    status_t     status;
  } cmd_split_t;

  // Slot returned to cbg_sq_fetch once its CQE is written
  typedef struct packed {
    slot_t slot;
    qid_t  sqid;
  } slot_free_t;

  // Host consumed entries of a CQ (CQ head doorbell)
  typedef struct packed {
    qid_t  cqid;
    qptr_t count;
  } cq_consumed_t;

  // Admin SQE passed whole to firmware, and firmware's answer
  typedef struct packed {
    slot_t slot;
    sqe_t  sqe;
  } admin_sqe_t;

  // discard frees the slot without a CQE (outstanding Asynchronous Event Requests
  // on a controller reset)
  typedef struct packed {
    slot_t       slot;
    logic        discard;
    logic [31:0] dw0;
    status_t     status;
  } admin_cpl_t;

  // Firmware's admin data move between host PRPs and the reserved buffer
  typedef struct packed {
    logic        to_host;
    host_addr_t  prp1;
    host_addr_t  prp2;
    logic [12:0] length;
    buf_id_t     buf_id;
  } admin_dma_req_t;

  typedef struct packed {status_t status;} admin_dma_rsp_t;

  // Token use reported at dispatch
  typedef struct packed {
    ns_t         ns;
    logic [31:0] bytes;
  } dispatch_t;

  // ---------------------------------------------------------------------------
  // Chunk tasks
  // ---------------------------------------------------------------------------

  typedef struct packed {
    tag_t         tag;
    slot_t        slot;
    task_kind_e   kind;
    ns_t          ns;
    dom_t         domain;
    lba_fmt_e     lba_fmt;
    chunk_t       chunk;
    sector_mask_t sectors;
    logic         dedup;
    logic         verify;
    logic         const_time;
    logic         fua;
    logic         has_buf;
    buf_id_t      buf_id;
  } task_new_t;

  // Class of a completed chunk for constant-time accounting
  typedef enum logic [1:0] {
    CtNone      = 2'd0,
    CtUnique    = 2'd1,
    CtDuplicate = 2'd2,
    CtDupWaited = 2'd3
  } ct_class_e;

  typedef struct packed {
    slot_t            slot;
    tag_t             tag;
    status_t          status;
    logic             const_time;
    dom_t             domain;
    ct_class_e        ct_class;
    logic [SpanW-1:0] span;
  } task_done_t;

  // ---------------------------------------------------------------------------
  // Servers of the sequencer
  // ---------------------------------------------------------------------------

  // cbg_prp_dma: host data in and out of a task's buffer. DmaListToBuffer
  // moves a Dataset Management range list over SGL and is never requested by
  // the sequencer.
  typedef enum logic [1:0] {
    DmaToBuffer     = 2'd0,
    DmaToHost       = 2'd1,
    DmaZeroHost     = 2'd2,
    DmaListToBuffer = 2'd3
  } dma_op_e;

  typedef struct packed {
    tag_t    tag;
    dma_op_e op;
    buf_id_t buf_id;
  } dma_req_t;

  typedef struct packed {
    tag_t    tag;
    status_t status;
  } dma_rsp_t;

  // cbg_sha_farm
  typedef struct packed {
    tag_t    tag;
    buf_id_t buf_id;
    ns_t     ns;
    dom_t    domain;
  } sha_req_t;

  typedef struct packed {
    tag_t    tag;
    digest_t digest;
  } sha_rsp_t;

  // cbg_lz4
  localparam int unsigned Lz4MaxBytes = 3584;
  localparam int unsigned Lz4LenW = 12;
  typedef logic [Lz4LenW-1:0] lz4_len_t;

  typedef struct packed {
    tag_t    tag;
    buf_id_t buf_id;
    ns_t     ns;
    dom_t    domain;
    logic    fixed_time;
  } lz4_req_t;

  typedef struct packed {
    tag_t     tag;
    logic     raw;
    lz4_len_t length;
  } lz4_rsp_t;

  // Index location of a block: none, bucket slot, or overflow slot
  typedef enum logic [1:0] {
    LocNone     = 2'd0,
    LocBucket   = 2'd1,
    LocOverflow = 2'd2
  } loc_kind_e;

  typedef struct packed {
    loc_kind_e   kind;
    logic [29:0] bucket;
    logic [5:0]  slot;
  } index_loc_t;

  // cbg_index
  typedef enum logic [1:0] {
    IdxLookup  = 2'd0,
    IdxUpsert  = 2'd1,
    IdxReadLoc = 2'd2,
    IdxDelete  = 2'd3
  } idx_op_e;

  typedef enum logic [2:0] {
    IdxHit        = 3'd0,
    IdxMiss       = 3'd1,
    IdxDone       = 3'd2,
    IdxNotIndexed = 3'd3,
    IdxError      = 3'd4
  } idx_result_e;

  typedef struct packed {
    tag_t       tag;
    idx_op_e    op;
    dom_t       domain;
    digest_t    digest;
    block_t     block;
    index_loc_t loc;
  } idx_req_t;

  typedef struct packed {
    tag_t        tag;
    idx_result_e result;
    dom_t        domain;
    digest_t     digest;
    block_t      block;
    index_loc_t  loc;
  } idx_rsp_t;

  // L2P entry in card DRAM
  typedef enum logic [1:0] {
    MapUnmapped = 2'd0,
    MapZero     = 2'd1,
    MapBlock    = 2'd2
  } map_state_e;

  typedef struct packed {
    map_state_e state;
    block_t     block;
  } l2p_entry_t;

  // cbg_map_ref
  // MapL2pSync writes back the L2P line of (ns, chunk) and MapSyncAll every
  // line dirty when it is taken; both answer after the DRAM write responses
  typedef enum logic [3:0] {
    MapL2pLookup = 4'd0,
    MapL2pUpdate = 4'd1,
    MapPin       = 4'd2,
    MapAlloc     = 4'd3,
    MapDecrement = 4'd4,
    MapSetLoc    = 4'd5,
    MapPush      = 4'd6,
    MapL2pSync   = 4'd7,
    MapSyncAll   = 4'd8
  } map_op_e;

  typedef enum logic [2:0] {
    MapOk          = 3'd0,
    MapDying       = 3'd1,
    MapSaturated   = 3'd2,
    MapRingEmpty   = 3'd3,
    MapReachedZero = 3'd4,
    MapError       = 3'd5
  } map_result_e;

  typedef struct packed {
    tag_t       tag;
    map_op_e    op;
    ns_t        ns;
    dom_t       domain;
    chunk_t     chunk;
    l2p_entry_t entry;
    block_t     block;
    index_loc_t loc;
  } map_req_t;

  typedef struct packed {
    tag_t        tag;
    map_result_e result;
    l2p_entry_t  entry;
    block_t      block;
    index_loc_t  loc;
  } map_rsp_t;

  // cbg_backend
  typedef enum logic [2:0] {
    BeWrite    = 3'd0,
    BeRead     = 3'd1,
    BeVerify   = 3'd2,
    BeFlush    = 3'd3,
    BeZeroFill = 3'd4
  } be_op_e;

  typedef enum logic [1:0] {
    BeOk       = 2'd0,
    BeMediaErr = 2'd1,
    BeMismatch = 2'd2
  } be_result_e;

  typedef struct packed {
    tag_t         tag;
    be_op_e       op;
    block_t       block;
    buf_id_t      buf_id;
    ns_t          ns;
    dom_t         domain;
    logic         fua;
    sector_mask_t sectors;
  } be_req_t;

  typedef struct packed {
    tag_t       tag;
    be_result_e result;
  } be_rsp_t;

  // ---------------------------------------------------------------------------
  // cbg_chunk_buf ports
  // ---------------------------------------------------------------------------

  typedef struct packed {
    buf_id_t   buf_id;
    line_idx_t line;
  } cb_rd_req_t;

  typedef struct packed {line_t data;} cb_rd_rsp_t;

  typedef struct packed {
    buf_id_t   buf_id;
    line_idx_t line;
    line_t     data;
  } cb_wr_req_t;

  typedef enum logic {
    BufHold    = 1'b0,
    BufRelease = 1'b1
  } buf_ref_op_e;

  typedef struct packed {
    buf_id_t     buf_id;
    buf_ref_op_e op;
  } buf_ref_t;

  // ---------------------------------------------------------------------------
  // cbg_meta_cache client port (64-byte lines)
  // ---------------------------------------------------------------------------

  // McWriteBack writes back one line if it is dirty and McWriteBackAll every
  // line dirty when the request is taken; each answers after the DRAM write
  // responses, with error set if any of them failed
  typedef enum logic [1:0] {
    McRead         = 2'd0,
    McWrite        = 2'd1,
    McWriteBack    = 2'd2,
    McWriteBackAll = 2'd3
  } mc_op_e;

  typedef struct packed {
    logic [7:0] id;
    mc_op_e     op;
    dram_addr_t addr;
    dom_t       domain;
    line_t      wdata;
  } mc_req_t;

  typedef struct packed {
    logic [7:0] id;
    mc_op_e     op;
    logic       error;
    line_t      rdata;
  } mc_rsp_t;

  // ---------------------------------------------------------------------------
  // Flash back end
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FlashRead  = 2'd0,
    FlashWrite = 2'd1,
    FlashFlush = 2'd2
  } flash_op_e;

  typedef struct packed {
    logic [7:0] tag;
    flash_op_e  op;
    logic       fua;
    dom_t       domain;
    block_t     block;
  } flash_cmd_t;

  typedef enum logic [1:0] {
    FlashOk         = 2'd0,
    FlashMediaError = 2'd1
  } flash_status_e;

  typedef struct packed {
    logic [7:0]    tag;
    flash_status_e status;
  } flash_cpl_t;

  // ---------------------------------------------------------------------------
  // Events and statistics pulses toward cbg_qos
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic fetch_error;
    logic cqe_error;
    logic dram_error;
    logic table_full;
    logic bad_sq_doorbell;
    logic bad_cq_doorbell;
  } event_t;

  typedef struct packed {
    logic cmd_done;
    logic cmd_error;
    logic chunk_unique;
    logic chunk_duplicate;
    logic chunk_zero;
    logic verify_mismatch;
    logic media_retry;
    logic media_error;
    logic capacity_exceeded;
    logic pin_failed;
    logic block_freed;
    logic msix_sent;
    logic chunk_held;
  } stat_t;

  // Cycles that constant-time holds added, counted alongside stat_t
  localparam int unsigned HeldW = SpanW + 4;

  // ---------------------------------------------------------------------------
  // Card DRAM AXI4 channels (32-byte beats, a 64-byte line is a 2-beat INCR burst)
  // ---------------------------------------------------------------------------

  localparam int unsigned DramIdWMax = 8;
  typedef logic [DramIdWMax-1:0] daxi_id_t;
  typedef logic [DramDataW-1:0] dram_data_t;

  typedef struct packed {
    daxi_id_t   id;
    dram_addr_t addr;
    logic [7:0] len;
  } daxi_ar_t;

  typedef struct packed {
    daxi_id_t   id;
    dram_data_t data;
    logic [1:0] resp;
    logic       last;
  } daxi_r_t;

  typedef struct packed {
    daxi_id_t   id;
    dram_addr_t addr;
    logic [7:0] len;
  } daxi_aw_t;

  typedef struct packed {
    dram_data_t             data;
    logic [DramDataW/8-1:0] strb;
    logic                   last;
  } daxi_w_t;

  typedef struct packed {
    daxi_id_t   id;
    logic [1:0] resp;
  } daxi_b_t;

  // Flash data stream beat (AXI4-Stream), 64 beats per 4 KiB block
  typedef struct packed {
    line_t      data;
    logic       last;
    logic [7:0] id;
  } fdata_t;

  // ---------------------------------------------------------------------------
  // Client port numbering
  // ---------------------------------------------------------------------------

  // Cycles from an accepted chunk buffer read to its response
  localparam int unsigned CbReadLatency = 3;

  // cbg_chunk_buf write ports
  localparam int unsigned CbWrHost = 0;
  localparam int unsigned CbWrFlash = 1;
  localparam int unsigned CbWrCsr = 2;
  localparam int unsigned CbNumWr = 3;

  // cbg_chunk_buf read ports
  localparam int unsigned CbRdHost = 0;
  localparam int unsigned CbRdSha = 1;
  localparam int unsigned CbRdFlash = 2;
  localparam int unsigned CbRdVerify = 3;
  localparam int unsigned CbRdCsr = 4;
  localparam int unsigned CbNumRd = 5;

  // cbg_meta_cache client ports
  localparam int unsigned McIndex = 0;
  localparam int unsigned McMapRef = 1;
  localparam int unsigned McNumClients = 2;


endpackage
