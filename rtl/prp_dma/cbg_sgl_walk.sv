// Walks the SGL of a multi-chunk command at task creation and queues the
// cursor of every task after the first, then an end entry with the walk's
// status. Each namespace runs at most one walk and keeps its list position in
// a few registers, with a two-beat window of the list in RAM read ahead of it
// by cbg_sgl_walk_fetch, which also prefetches windows for queued commands.
// A pipelined step shared by all namespaces handles one descriptor per cycle.
module cbg_sgl_walk
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type sgl_walk_start_t = cbg_sgl_pkg::sgl_walk_start_t,
    parameter type sgl_walk_entry_t = cbg_sgl_pkg::sgl_walk_entry_t,
    parameter type sgl_prefetch_t = cbg_sgl_pkg::sgl_prefetch_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter logic [HostIdW-1:0] FirstId = SglWalkFirstId,
    parameter int unsigned Ids = SglWalkIds,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned ReserveIds = 2
) (
    input logic clk,
    input logic rst_n,
    input logic start_valid,
    output logic start_ready,
    input sgl_walk_start_t start,
    output logic [Cfg.NumNs-1:0] entry_avail,
    input logic entry_rd_en,
    input ns_t entry_rd_ns,
    output sgl_walk_entry_t entry_rd_data,
    input logic entry_pop,
    input ns_t entry_pop_ns,
    input logic prefetch_valid,
    output logic prefetch_ready,
    input sgl_prefetch_t prefetch,
    output logic [Cfg.NumNs-1:0] prefetch_ok,
    output logic ar_valid,
    input logic ar_ready,
    output haxi_ar_t ar,
    input logic r_valid,
    input haxi_r_t r,
    output logic idle
);

  localparam int unsigned NsWidth = $clog2(Cfg.NumNs);
  localparam int unsigned QueueSlotWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned Lanes = 8;
  localparam int unsigned QwordW = $clog2(Lanes);
  localparam int unsigned DescQwords = 2;
  localparam int unsigned LaneWidth = 64;
  localparam int unsigned EntryWidth = $bits(sgl_walk_entry_t);
  localparam int unsigned BoundaryWidth = 13;
  localparam logic [BoundaryWidth-1:0] ChunkBytes = 13'd4096;
  localparam logic [31:0] BoundSlack = 32'd16;
  // Every RAM here is placed on register-file macros. In flops the beat
  // window alone would take 32,768 registers.
  localparam int unsigned RamFlopBits = 1024;

  typedef logic [NsWidth-1:0] ns_index_t;
  typedef logic [CountWidth-1:0] queue_count_t;
  typedef logic [QueueSlotWidth-1:0] queue_slot_t;
  typedef logic [BoundaryWidth-1:0] boundary_t;
  typedef logic [QwordW-1:0] qword_t;
  typedef logic [QwordW:0] qword_sum_t;
  typedef logic [SegLeftW-1:0] seg_left_t;

  // Start values of a walk
  typedef struct packed {
    sgl_desc_t   sgl1;
    logic [31:0] xfer_bytes;
    boundary_t   first_len;
    logic [31:0] bound;
  } start_record_t;

  // Byte counts of a walk, read and written only by the step
  typedef struct packed {
    status_t     end_status;
    logic [31:0] offset;
    boundary_t   to_boundary;
    logic [31:0] to_end;
    logic [31:0] budget;
  } walk_counts_t;

  // Walk state per namespace
  logic            [Cfg.NumNs-1:0] active;
  logic            [Cfg.NumNs-1:0] ending;
  logic            [Cfg.NumNs-1:0] in_sgl1;
  logic            [Cfg.NumNs-1:0] no_bucket;
  logic            [Cfg.NumNs-1:0] seg_last;
  logic            [Cfg.NumNs-1:0] fresh;
  logic            [Cfg.NumNs-1:0] exhausted;
  logic            [Cfg.NumNs-1:0] walking;
  host_addr_t                      next_addr        [Cfg.NumNs];
  seg_left_t                       seg_left         [Cfg.NumNs];

  // Window of each walk: the slot holds the beat whose address bit 6 equals
  // the slot index
  sgl_beat_e                       slot_state       [Cfg.NumNs] [2];
  sgl_frame_t                      walk_frame       [Cfg.NumNs];
  logic                            beat_write;
  ns_index_t                       beat_ns;
  sgl_frame_t                      beat_frame;
  logic                            beat_slot;
  logic                            reads_idle;

  // Cursor queues
  queue_slot_t                     queue_head       [Cfg.NumNs];
  queue_slot_t                     queue_tail       [Cfg.NumNs];
  queue_count_t                    queue_count      [Cfg.NumNs];

  // Step, first stage
  logic            [Cfg.NumNs-1:0] step_request;
  logic                            pick_valid;
  // One-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [Cfg.NumNs-1:0] pick_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  ns_index_t                       pick_ns;
  host_addr_t                      pick_addr;
  qword_t                          pick_qword;
  logic                            pick_slot;
  sgl_frame_t                      pick_frame;

  // Step, second stage
  logic                            step_valid;
  ns_index_t                       step_ns;
  host_addr_t                      step_read_addr;
  sgl_beat_e                       step_first_beat;
  sgl_beat_e                       step_second_beat;
  logic            [LaneWidth-1:0] lane_data        [    Lanes];
  start_record_t                   start_record;
  start_record_t                   start_data;
  walk_counts_t                    counts_data;
  walk_counts_t                    counts;
  logic                            bypass_valid;
  ns_index_t                       bypass_ns;
  walk_counts_t                    bypass_counts;
  logic            [LaneWidth-1:0] window           [    Lanes];
  sgl_desc_t                       desc;
  logic                            advanced;
  logic                            window_ok;
  logic                            beats_ready;
  logic                            beats_error;
  logic                            step_update;
  logic                            step_release;
  logic                            free_beat;
  logic                            follow;
  logic                            follow_list;
  logic                            followed;
  ns_index_t                       followed_ns;

  // Next state of the stepped namespace
  logic                            new_ending;
  logic                            new_in_sgl1;
  logic                            new_seg_last;
  host_addr_t                      new_next_addr;
  seg_left_t                       new_seg_left;
  walk_counts_t                    new_counts;

  // Queue push
  logic                            push_valid;
  sgl_walk_entry_t                 push_entry;
  logic                            push_room;

  logic                            open;
  logic                            pop_take;
  logic                            start_take;
  ns_index_t                       start_ns;
  ns_index_t                       pop_ns;

  cbg_port_open u_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (open)
  );

  assign pop_take = open && entry_pop;

  // Start
  assign start_ns = ns_index_t'(start.ns);
  assign start_ready = open && !active[start_ns];
  assign start_take = start_valid && start_ready;

  always_comb begin
    start_record.sgl1 = start.sgl1;
    start_record.xfer_bytes = start.xfer_bytes;
    start_record.first_len = boundary_t'(start.first_len);
    start_record.bound = {1'b0, start.xfer_bytes[31:1]} + BoundSlack;
  end

  cbg_ram_1r1w #(
      .Depth      (Cfg.NumNs),
      .Width      ($bits(start_record_t)),
      .OutputReg  (1'b0),
      .MaxFlopBits(RamFlopBits)
  ) u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (start_take),
      .wr_addr(start_ns),
      .wr_data(start_record),
      .rd_en  (pick_valid),
      .rd_addr(pick_ns),
      .rd_data(start_data)
  );

  // List reads and prefetches
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      walking[ns] = active[ns] && !ending[ns] && !in_sgl1[ns] && seg_left[ns] != '0 && !exhausted[ns];
    end
  end

  cbg_sgl_walk_fetch #(
      .Cfg           (Cfg),
      .sgl_prefetch_t(sgl_prefetch_t),
      .haxi_ar_t     (haxi_ar_t),
      .haxi_r_t      (haxi_r_t),
      .FirstId       (FirstId),
      .Ids           (Ids),
      .ReserveIds    (ReserveIds)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .open          (open),
      .active        (active),
      .walking       (walking),
      .next_addr     (next_addr),
      .seg_left      (seg_left),
      .start_take    (start_take),
      .start_ns      (start_ns),
      .start_frame   (start.frame),
      .start_tag     (start.tag),
      .free_beat     (free_beat),
      .free_ns       (step_ns),
      .free_slot     (next_addr[step_ns][6]),
      .clear         (follow_list || step_release),
      .clear_ns      (step_ns),
      .walk_frame    (walk_frame),
      .window        (slot_state),
      .prefetch_valid(prefetch_valid),
      .prefetch_ready(prefetch_ready),
      .prefetch      (prefetch),
      .prefetch_ok   (prefetch_ok),
      .beat_write    (beat_write),
      .beat_ns       (beat_ns),
      .beat_frame    (beat_frame),
      .beat_slot     (beat_slot),
      .ar_valid      (ar_valid),
      .ar_ready      (ar_ready),
      .ar            (ar),
      .r_valid       (r_valid),
      .r             (r),
      .reads_idle    (reads_idle)
  );

  // Beat window, one RAM per descriptor qword so that a descriptor crossing
  // into the second beat is read in one cycle
  for (genvar lane = 0; lane < int'(Lanes); lane++) begin : g_lane
    logic lane_slot;
    if (lane == int'(Lanes) - 1) begin : g_top
      assign lane_slot = pick_slot;
    end else begin : g_wrap
      assign lane_slot = pick_slot ^ (qword_t'(lane) < pick_qword);
    end

    cbg_ram_1r1w #(
        .Depth      (2 * SglWalkFrames * Cfg.NumNs),
        .Width      (LaneWidth),
        .OutputReg  (1'b0),
        .MaxFlopBits(RamFlopBits)
    ) u_lane (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (beat_write),
        .wr_addr({beat_ns, beat_frame, beat_slot}),
        .wr_data(r.data[lane*LaneWidth+:LaneWidth]),
        .rd_en  (pick_valid),
        .rd_addr({pick_ns, pick_frame, lane_slot}),
        .rd_data(lane_data[lane])
    );
  end

  // Step, first stage: pick a namespace that looks ready and read its
  // descriptor. The state it sees may be one step old, so the second stage
  // checks again.
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      logic first_ok;
      logic second_ok;
      logic in_flight;
      first_ok = slot_state[ns][next_addr[ns][6]] inside {SglBeatFull, SglBeatError};
      second_ok = slot_state[ns][!next_addr[ns][6]] inside {SglBeatFull, SglBeatError};
      in_flight = slot_state[ns][0] == SglBeatWait || slot_state[ns][1] == SglBeatWait;
      step_request[ns] = active[ns] && 32'(queue_count[ns]) < QueueDepth;
      if (ending[ns]) step_request[ns] = step_request[ns] && !in_flight;
      else if (!in_sgl1[ns] && seg_left[ns] != '0 && !exhausted[ns])
        step_request[ns] = step_request[ns] && first_ok &&
            (next_addr[ns][5:3] != qword_t'(Lanes - 1) || second_ok);
    end
  end

  cbg_rr_arb #(
      .Requesters(Cfg.NumNs),
      .HoldGrant (1'b0)
  ) u_step_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (step_request),
      .hold     (1'b0),
      .accept   (pick_valid),
      .gnt_valid(pick_valid),
      .gnt      (pick_gnt),
      .gnt_index(pick_ns)
  );

  assign pick_addr  = next_addr[pick_ns];
  assign pick_qword = pick_addr[5:3];
  assign pick_slot  = pick_addr[6];
  assign pick_frame = walk_frame[pick_ns];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid       <= 1'b0;
      followed         <= 1'b0;
      followed_ns      <= '0;
      step_ns          <= '0;
      step_read_addr   <= '0;
      step_first_beat  <= SglBeatEmpty;
      step_second_beat <= SglBeatEmpty;
    end else begin
      step_valid <= pick_valid;
      followed <= follow;
      followed_ns <= step_ns;
      if (pick_valid) begin
        step_ns          <= pick_ns;
        step_read_addr   <= pick_addr;
        step_first_beat  <= slot_state[pick_ns][pick_slot];
        step_second_beat <= slot_state[pick_ns][!pick_slot];
      end
    end
  end

  // Step, second stage: the descriptor at the namespace's position now is
  // the one read, or the one after it when the previous step moved on. A pick
  // made while the previous step followed a segment is dropped, because the
  // new position can look like the next descriptor of the old window.
  always_comb begin
    logic [HostAddrW-1:0] delta;
    qword_t read_qword;
    qword_sum_t low_qword;
    sgl_beat_e low_beat;
    sgl_beat_e high_beat;
    read_qword = step_read_addr[5:3];
    for (int qword = 0; qword < int'(Lanes); qword++) begin
      window[qword] = lane_data[read_qword+qword_t'(qword)];
    end
    delta = next_addr[step_ns] - step_read_addr;
    advanced = delta == HostAddrW'(16);
    window_ok = (delta == '0 || advanced) && !(followed && followed_ns == step_ns);
    desc = advanced ? sgl_desc_t'({window[3], window[2]}) : sgl_desc_t'({window[1], window[0]});
    low_qword = {1'b0, read_qword} + (advanced ? qword_sum_t'(DescQwords) : '0);
    low_beat = low_qword[QwordW] ? step_second_beat : step_first_beat;
    high_beat = (low_qword >= qword_sum_t'(Lanes - 1)) ? step_second_beat : step_first_beat;
    beats_ready = low_beat inside {SglBeatFull, SglBeatError} &&
        high_beat inside {SglBeatFull, SglBeatError};
    beats_error = low_beat == SglBeatError || high_beat == SglBeatError;
    if (in_sgl1[step_ns]) desc = start_data.sgl1;
  end

  // Byte counts: the start values on the first step of a walk, the ones the
  // previous step wrote when it served the same namespace (the RAM read
  // missed that write), else the RAM
  cbg_ram_1r1w #(
      .Depth      (Cfg.NumNs),
      .Width      ($bits(walk_counts_t)),
      .OutputReg  (1'b0),
      .MaxFlopBits(RamFlopBits)
  ) u_counts (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (step_update),
      .wr_addr(step_ns),
      .wr_data(new_counts),
      .rd_en  (pick_valid),
      .rd_addr(pick_ns),
      .rd_data(counts_data)
  );

  always_comb begin
    if (fresh[step_ns]) begin
      counts.end_status = StsSuccess;
      counts.offset = '0;
      counts.to_boundary = start_data.first_len;
      counts.to_end = start_data.xfer_bytes;
      counts.budget = start_data.bound;
    end else if (bypass_valid && bypass_ns == step_ns) begin
      counts = bypass_counts;
    end else begin
      counts = counts_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid  <= 1'b0;
      bypass_ns     <= '0;
      bypass_counts <= '0;
    end else begin
      bypass_valid <= step_update;
      if (step_update) begin
        bypass_ns     <= step_ns;
        bypass_counts <= new_counts;
      end
    end
  end

  assign push_room = 32'(queue_count[step_ns]) < QueueDepth;

  always_comb begin
    logic        list_desc;
    logic        is_data;
    logic        is_segment;
    logic [31:0] remaining;
    logic [31:0] boundary_offset;
    logic        boundary_inside;

    new_ending                 = ending[step_ns];
    new_in_sgl1                = in_sgl1[step_ns];
    new_seg_last               = seg_last[step_ns];
    new_next_addr              = next_addr[step_ns];
    new_seg_left               = seg_left[step_ns];
    new_counts                 = counts;
    step_update                = 1'b0;
    step_release               = 1'b0;
    push_valid                 = 1'b0;
    free_beat                  = 1'b0;
    follow                     = 1'b0;

    push_entry                 = '0;
    push_entry.cursor.desc     = desc;
    push_entry.cursor.offset   = counts.offset + 32'(counts.to_boundary);
    push_entry.cursor.next     = in_sgl1[step_ns] ? '0 : next_addr[step_ns] + HostAddrW'(16);
    push_entry.cursor.seg_left = in_sgl1[step_ns] ? '0 : seg_left[step_ns] - 1'b1;
    push_entry.cursor.seg_last = in_sgl1[step_ns] || seg_last[step_ns];

    list_desc                  = !in_sgl1[step_ns];
    is_data                    = desc.sgl_type == SglDataBlock || desc.sgl_type == SglBitBucket;
    is_segment                 = desc.sgl_type == SglSegment || desc.sgl_type == SglLastSegment;
    remaining                  = desc.length - counts.offset;
    boundary_offset            = 32'(counts.to_boundary);
    boundary_inside            = boundary_offset < counts.to_end && boundary_offset < remaining;

    if (!step_valid || !active[step_ns] || !push_room) begin
      // Nothing to do, or a stale pick
    end else if (ending[step_ns]) begin
      // The end entry goes out once every read of the walk has returned
      if (slot_state[step_ns][0] != SglBeatWait && slot_state[step_ns][1] != SglBeatWait) begin
        push_valid = 1'b1;
        push_entry = '0;
        push_entry.walk_end = 1'b1;
        push_entry.status = counts.end_status;
        step_release = 1'b1;
      end
    end else if (list_desc && seg_left[step_ns] == '0) begin
      step_update = 1'b1;
      new_ending = 1'b1;
      new_counts.end_status = StsDataSglLength;
    end else if (list_desc && counts.budget == '0) begin
      // One descriptor over the bound ends the walk without waiting for its beat
      step_update = 1'b1;
      new_ending = 1'b1;
      new_counts.end_status = StsInvalidSglCount;
    end else if (list_desc && !(window_ok && beats_ready)) begin
      // Window read before the beats arrived or before a segment was followed
    end else if (list_desc && beats_error) begin
      step_update = 1'b1;
      new_ending = 1'b1;
      new_counts.end_status = StsDataTransferError;
    end else if (desc.subtype != SglSubAddress || !(is_data || is_segment) ||
                 (desc.sgl_type == SglBitBucket && no_bucket[step_ns])) begin
      step_update = 1'b1;
      new_ending = 1'b1;
      new_counts.end_status = StsSglTypeInvalid;
    end else if (is_data && (desc.length[1:0] != '0 ||
                             (desc.sgl_type == SglDataBlock && desc.addr[1:0] != '0))) begin
      step_update = 1'b1;
      new_ending = 1'b1;
      new_counts.end_status = StsSglGranularity;
    end else if (is_segment && (desc.addr[2:0] != '0 || desc.length[3:0] != '0 ||
                                desc.length == '0 || (list_desc && (seg_left[step_ns] !=
                                seg_left_t'(1) || seg_last[step_ns])))) begin
      step_update = 1'b1;
      new_ending = 1'b1;
      new_counts.end_status = StsInvalidSglSegment;
    end else if (is_segment) begin
      step_update       = 1'b1;
      follow            = 1'b1;
      new_in_sgl1       = 1'b0;
      new_next_addr     = desc.addr;
      new_seg_left      = seg_left_t'(desc.length >> 4);
      new_seg_last      = desc.sgl_type == SglLastSegment;
      new_counts.offset = '0;
      if (list_desc) new_counts.budget = counts.budget - 1'b1;
    end else if (boundary_inside) begin
      // Task boundary inside this descriptor. A boundary at the very end of a
      // descriptor goes to the next one that holds bytes, so we never push a
      // cursor whose offset equals its length.
      step_update            = 1'b1;
      push_valid             = 1'b1;
      new_counts.offset      = counts.offset + boundary_offset;
      new_counts.to_end      = counts.to_end - boundary_offset;
      new_counts.to_boundary = ChunkBytes;
    end else if (remaining >= counts.to_end) begin
      step_update = 1'b1;
      new_ending = 1'b1;
      new_counts.end_status = StsSuccess;
    end else begin
      // Descriptor used up, move to the next one of the segment
      step_update            = 1'b1;
      new_counts.offset      = '0;
      new_counts.to_end      = counts.to_end - remaining;
      new_counts.to_boundary = counts.to_boundary - boundary_t'(remaining);
      if (list_desc) begin
        new_next_addr     = next_addr[step_ns] + HostAddrW'(16);
        new_seg_left      = seg_left[step_ns] - 1'b1;
        new_counts.budget = counts.budget - 1'b1;
        free_beat         = new_next_addr[6] != next_addr[step_ns][6];
      end else begin
        new_in_sgl1  = 1'b0;
        new_seg_left = '0;
      end
    end
  end

  // Following SGL1 keeps the window, which may already hold the beat
  // prefetched for this command
  assign follow_list = follow && !in_sgl1[step_ns];

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= '0;
      ending    <= '0;
      in_sgl1   <= '0;
      no_bucket <= '0;
      seg_last  <= '0;
      fresh     <= '0;
      exhausted <= '0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        next_addr[ns] <= '0;
        seg_left[ns]  <= '0;
      end
    end else begin
      if (start_take) begin
        active[start_ns]    <= 1'b1;
        ending[start_ns]    <= 1'b0;
        in_sgl1[start_ns]   <= 1'b1;
        no_bucket[start_ns] <= start.no_bucket;
        seg_last[start_ns]  <= 1'b0;
        fresh[start_ns]     <= 1'b1;
        exhausted[start_ns] <= 1'b0;
        next_addr[start_ns] <= '0;
        seg_left[start_ns]  <= '0;
      end
      if (step_release) begin
        active[step_ns] <= 1'b0;
        ending[step_ns] <= 1'b0;
      end
      if (step_update) begin
        ending[step_ns]    <= new_ending;
        in_sgl1[step_ns]   <= new_in_sgl1;
        seg_last[step_ns]  <= new_seg_last;
        fresh[step_ns]     <= 1'b0;
        exhausted[step_ns] <= new_counts.budget == '0;
        next_addr[step_ns] <= new_next_addr;
        seg_left[step_ns]  <= new_seg_left;
      end
    end
  end

  // Cursor queues
  assign pop_ns = ns_index_t'(entry_pop_ns);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        queue_head[ns]  <= '0;
        queue_tail[ns]  <= '0;
        queue_count[ns] <= '0;
      end
    end else begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        logic ns_push;
        logic ns_pop;
        ns_push = push_valid && step_ns == ns_index_t'(ns);
        ns_pop  = pop_take && pop_ns == ns_index_t'(ns);
        if (ns_push) queue_tail[ns] <= queue_tail[ns] + 1'b1;
        if (ns_pop) queue_head[ns] <= queue_head[ns] + 1'b1;
        queue_count[ns] <= queue_count[ns] + queue_count_t'(ns_push) - queue_count_t'(ns_pop);
      end
    end
  end

  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) entry_avail[ns] = queue_count[ns] != '0;
  end

  logic [EntryWidth-1:0] entry_word;

  cbg_ram_1r1w #(
      .Depth    (Cfg.NumNs * QueueDepth),
      .Width    (EntryWidth),
      .OutputReg(1'b0)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_valid),
      .wr_addr({step_ns, queue_tail[step_ns]}),
      .wr_data(push_entry),
      .rd_en  (entry_rd_en),
      .rd_addr({ns_index_t'(entry_rd_ns), queue_head[ns_index_t'(entry_rd_ns)]}),
      .rd_data(entry_word)
  );

  assign entry_rd_data = sgl_walk_entry_t'(entry_word);

  // Idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      logic queued;
      queued = 1'b0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) queued = queued | (queue_count[ns] != '0);
      idle <= active == '0 && !start_take && reads_idle && !queued;
    end
  end

`ifndef SYNTHESIS
  // Ports
  assert property (@(posedge clk) disable iff (!rst_n) pop_take |-> entry_avail[pop_ns])
  else $error("pop of an empty cursor queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_rd_en |-> entry_avail[ns_index_t'(entry_rd_ns)])
  else $error("read of an empty cursor queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> start.first_len != '0 && start.first_len <= ChunkBytes)
  else $error("walk started with a first task of no bytes or over a chunk");

  // Queue and window accounting
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> 32'(queue_count[step_ns]) < QueueDepth)
  else $error("push into a full cursor queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      step_release |-> slot_state[step_ns][0] != SglBeatWait && slot_state[step_ns][1] != SglBeatWait)
  else $error("walk ended with a list read in flight");
  assert property (@(posedge clk) disable iff (!rst_n) !(step_release && start_take && start_ns == step_ns))
  else $error("start and end of one walk in the same cycle");
`endif

endmodule
