// SGL walk and data movement messages inside cbg_prp_dma

package cbg_sgl_pkg;

  import cbg_pkg::*;

  localparam int unsigned SglCtxs = 8;
  localparam int unsigned SglCtxW = $clog2(SglCtxs);
  localparam int unsigned SegLeftW = 28;

  // Host read IDs of the SGL blocks (the PRP blocks keep 0 to 72, 126 and 127)
  localparam logic [HostIdW-1:0] SglWalkFirstId = 8'd80;
  localparam int unsigned SglWalkIds = 8;
  localparam logic [HostIdW-1:0] SglListFirstId = 8'd88;
  localparam logic [HostIdW-1:0] SglDataFirstId = 8'd96;

  // Host write IDs of the SGL write engine, one per context
  localparam logic [HostIdW-1:0] SglWriteFirstId = 8'd16;

  // Descriptor bounds: per walk at task creation, per task at DMA time
  localparam int unsigned SglTaskDescBound = 2064;

  // Beat windows of the walker per namespace, one per command queue slot
  // modulo this count, so up to three queued commands have their first beat
  // prefetched beside the running walk
  localparam int unsigned SglWalkFrames = 4;
  localparam int unsigned SglWalkFrameW = $clog2(SglWalkFrames);

  typedef logic [SglWalkFrameW-1:0] sgl_frame_t;

  // State of one beat of a walker window
  typedef enum logic [1:0] {
    SglBeatEmpty,
    SglBeatWait,
    SglBeatFull,
    SglBeatError
  } sgl_beat_e;

  // Position in a list: the descriptor that holds the next byte (or a
  // Segment or Last Segment to follow), the bytes of it already used, and
  // where the rest of its segment lies
  typedef struct packed {
    sgl_desc_t           desc;
    logic [31:0]         offset;
    host_addr_t          next;
    logic [SegLeftW-1:0] seg_left;
    logic                seg_last;
  } sgl_cursor_t;

  // Walk of a multi-chunk command, started when it heads its namespace queue
  typedef struct packed {
    ns_t         ns;
    sgl_frame_t  frame;
    slot_t       tag;
    logic        no_bucket;
    sgl_desc_t   sgl1;
    logic [31:0] xfer_bytes;
    logic [12:0] first_len;
  } sgl_walk_start_t;

  // Read of the first list beat of a command queued behind its namespace's head
  typedef struct packed {
    ns_t        ns;
    sgl_frame_t frame;
    slot_t      tag;
    host_addr_t addr;
  } sgl_prefetch_t;

  // Entry of a namespace's cursor queue: a task's cursor, or the walk's end
  typedef struct packed {
    logic        walk_end;
    status_t     status;
    sgl_cursor_t cursor;
  } sgl_walk_entry_t;

  // Task record of an SGL task, written at task creation
  typedef struct packed {
    ns_t         ns;
    logic [12:0] length;
    line_idx_t   first_line;
    sgl_cursor_t cursor;
  } sgl_record_t;

  // DMA request of an SGL task, from cbg_prp_resolve to the SGL resolver
  typedef struct packed {
    tag_t        tag;
    dma_op_e     op;
    buf_id_t     buf_id;
    sgl_record_t rec;
  } sgl_req_t;

  // Host piece of a task, or the mark that closes the task's piece stream
  typedef struct packed {
    tag_t        tag;
    ns_t         ns;
    dma_op_e     op;
    buf_id_t     buf_id;
    host_addr_t  addr;
    logic [12:0] length;
    logic [11:0] buf_offset;
    logic        bucket;
    logic        last;
    logic        error;
    status_t     status;
  } sgl_piece_t;

  typedef logic [SglCtxW-1:0] sgl_ctx_t;

  // Task finished by an SGL engine: its DMA response and its context
  typedef struct packed {
    sgl_ctx_t ctx;
    tag_t     tag;
    status_t  status;
  } sgl_done_t;

endpackage
