// Unit testbench of the SGL resolver with host memory and engine models
module tb_sgl_resolve;
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;

  function automatic cbg_cfg_t sgl_config();
    cbg_cfg_t config_value;
    config_value = CbgCfgFull;
    config_value.Sgl = 1;
    return config_value;
  endfunction

  localparam cbg_cfg_t Cfg = sgl_config();
  localparam int unsigned Ns = Cfg.NumNs;
  localparam int unsigned Tags = Cfg.NumTags;
  localparam int unsigned Ctxs = SglCtxs;
  localparam int unsigned CtxPerNs = Ctxs / 2;
  localparam int unsigned Watchdog = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic req_valid;
  logic req_ready;
  sgl_req_t req;
  logic [Ctxs-1:0] piece_valid;
  logic [Ctxs-1:0] piece_ready;
  sgl_piece_t piece[Ctxs];
  logic [1:0] release_valid;
  sgl_ctx_t release_ctx[2];
  logic ar_valid;
  logic ar_ready;
  haxi_ar_t ar;
  logic r_valid;
  haxi_r_t r;
  logic idle;

  cbg_sgl_resolve #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .piece_valid  (piece_valid),
      .piece_ready  (piece_ready),
      .piece        (piece),
      .release_valid(release_valid),
      .release_ctx  (release_ctx),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar           (ar),
      .r_valid      (r_valid),
      .r            (r),
      .idle         (idle)
  );

  // ---------------------------------------------------------------------------
  // Knobs, counters, helpers
  // ---------------------------------------------------------------------------

  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  int ar_ready_pct = 80;
  int piece_ready_pct = 70;
  int latency_min = 4;
  int latency_max = 60;
  int release_delay_max = 20;
  int req_gap_pct = 30;
  int hold_latency = 4000;
  bit hold_ns[Ns];
  bit block_ns[Ns];
  bit any_blocked = 1'b0;

  int tasks_sent = 0;
  int tasks_done = 0;
  int pieces_total = 0;
  int bucket_pieces = 0;
  int split_pieces = 0;
  int list_reads = 0;
  int status_seen[int];
  longint last_done_cycle[Ns];
  int done_per_ns[Ns];
  int held_reads = 0;
  longint first_held_return = -1;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------

  byte unsigned mem[longint unsigned];
  bit list_beat[longint unsigned];
  bit error_beat[longint unsigned];
  bit slow_beat[longint unsigned];
  int beat_owner[longint unsigned];
  longint unsigned list_ptr[Ns];

  function automatic byte unsigned mem_rd(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void write_desc(longint unsigned at, logic [3:0] desc_type,
                                     logic [3:0] subtype, int unsigned length,
                                     longint unsigned addr, int ns);
    sgl_desc_t desc;
    desc          = '0;
    desc.sgl_type = desc_type;
    desc.subtype  = subtype;
    desc.length   = length;
    desc.addr     = addr;
    for (int b = 0; b < 16; b++) begin
      mem[at+b] = desc[8*b+:8];
      list_beat[(at+b)>>6] = 1'b1;
      beat_owner[(at+b)>>6] = ns;
    end
  endfunction

  function automatic sgl_desc_t read_desc(longint unsigned at);
    sgl_desc_t desc;
    for (int b = 0; b < 16; b++) desc[8*b+:8] = mem_rd(at + b);
    return desc;
  endfunction

  function automatic bit desc_read_error(longint unsigned at);
    return error_beat.exists(at >> 6) || error_beat.exists((at + 15) >> 6);
  endfunction

  // Lists of namespace n live in their own 4 GiB region
  function automatic longint unsigned list_alloc(int ns, int descs, bit beat_aligned);
    longint unsigned at;
    at = list_ptr[ns] + (beat_aligned ? 0 : 8 * urand(0, 7));
    list_ptr[ns] = ((at + 16 * descs + 63) >> 6 << 6) + 64 * urand(1, 3);
    return at;
  endfunction

  function automatic longint unsigned data_addr();
    longint unsigned page;
    int unsigned offset;
    page   = {24'd0, $urandom} << 12;
    offset = chance(40) ? 4096 - 4 * urand(1, 64) : 4 * urand(0, 1023);
    return page + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference: a task's pieces from its cursor, by the descriptor rules
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int length;
    int buf_offset;
    bit bucket;
    bit last;
  } exp_piece_t;

  function automatic status_t desc_check(sgl_desc_t desc, bit from_list, longint unsigned seg_left,
                                         bit seg_last, dma_op_e op);
    bit segment;
    segment = desc.sgl_type == SglSegment || desc.sgl_type == SglLastSegment;
    if (desc.subtype != SglSubAddress || desc.sgl_type > SglLastSegment) return StsSglTypeInvalid;
    if (desc.sgl_type == SglBitBucket && op == DmaToBuffer) return StsSglTypeInvalid;
    if (desc.sgl_type == SglDataBlock && (desc.addr % 4 != 0 || desc.length % 4 != 0))
      return StsSglGranularity;
    if (desc.sgl_type == SglBitBucket && desc.length % 4 != 0) return StsSglGranularity;
    if (segment && (desc.addr % 8 != 0 || desc.length % 16 != 0 || desc.length == 0))
      return StsInvalidSglSegment;
    if (segment && from_list && (seg_left != 0 || seg_last)) return StsInvalidSglSegment;
    return StsSuccess;
  endfunction

  function automatic status_t reference(sgl_req_t request, output exp_piece_t pieces[$]);
    sgl_desc_t desc;
    longint unsigned offset;
    longint unsigned next;
    longint unsigned seg_left;
    bit seg_last;
    bit from_list;
    int remaining;
    int buf_offset;
    int taken;
    status_t status;

    pieces.delete();
    desc = request.rec.cursor.desc;
    offset = request.rec.cursor.offset;
    next = request.rec.cursor.next;
    seg_left = request.rec.cursor.seg_left;
    seg_last = request.rec.cursor.seg_last;
    from_list = 1'b0;
    remaining = request.rec.length;
    buf_offset = 64 * request.rec.first_line;
    taken = 0;
    forever begin
      status = desc_check(desc, from_list, seg_left, seg_last, request.op);
      if (status != StsSuccess) return status;
      if (desc.sgl_type == SglSegment || desc.sgl_type == SglLastSegment) begin
        next = desc.addr;
        seg_left = desc.length / 16;
        seg_last = desc.sgl_type == SglLastSegment;
      end else begin
        while (offset < desc.length && remaining > 0) begin
          exp_piece_t one;
          longint unsigned size;
          size = desc.length - offset;
          if (size > remaining) size = remaining;
          one.bucket = desc.sgl_type == SglBitBucket;
          one.addr   = one.bucket ? 0 : desc.addr + offset;
          if (!one.bucket && (one.addr % 4096) + size > 4096) size = 4096 - one.addr % 4096;
          one.length = int'(size);
          one.buf_offset = buf_offset % 4096;
          remaining -= int'(size);
          one.last = remaining == 0;
          buf_offset += int'(size);
          offset += size;
          pieces.push_back(one);
        end
        if (remaining == 0) return StsSuccess;
      end
      if (seg_left == 0) return StsDataSglLength;
      if (taken == SglTaskDescBound) return StsInvalidSglCount;
      if (desc_read_error(next)) return StsDataTransferError;
      desc = read_desc(next);
      next += 16;
      seg_left--;
      taken++;
      offset = 0;
      from_list = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard per tag
  // ---------------------------------------------------------------------------

  bit tag_busy[Tags];
  sgl_req_t tag_req[Tags];
  exp_piece_t tag_pieces[Tags][$];
  status_t tag_status[Tags];
  int tag_taken[Tags];
  sgl_req_t send_q[$];

  function automatic int free_tag();
    int start;
    start = urand(0, Tags - 1);
    for (int k = 0; k < int'(Tags); k++) begin
      int t;
      t = (start + k) % Tags;
      if (!tag_busy[t]) return t;
    end
    return -1;
  endfunction

  // Queue one request; the expected result is computed now from host memory
  task automatic enqueue(int ns, dma_op_e op, int length, int first_line, sgl_cursor_t cursor);
    int t;
    sgl_req_t request;
    exp_piece_t expected[$];
    t = free_tag();
    while (t < 0) begin
      @(posedge clk);
      t = free_tag();
    end
    request = '0;
    request.tag = tag_t'(t);
    request.op = op;
    request.buf_id = buf_id_t'(urand(0, Cfg.NumBufs - 1));
    request.rec.ns = ns_t'(ns);
    request.rec.length = 13'(length);
    request.rec.first_line = line_idx_t'(first_line);
    request.rec.cursor = cursor;
    tag_busy[t] = 1'b1;
    tag_req[t] = request;
    tag_status[t] = reference(request, expected);
    tag_pieces[t] = expected;
    tag_taken[t] = 0;
    status_seen[int'(tag_status[t])]++;
    send_q.push_back(request);
    tasks_sent++;
  endtask

  // ---------------------------------------------------------------------------
  // Request driver, host read model, engine models
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    longint due;
  } host_read_t;

  typedef struct {
    longint due;
    int ctx;
  } release_t;

  host_read_t host_q[Ctxs][$];
  int outstanding[Ctxs];
  release_t release_q[2][$];
  bit ctx_busy[Ctxs];
  int ctx_tag[Ctxs];

  function automatic void model_clear();
    send_q.delete();
    for (int c = 0; c < int'(Ctxs); c++) begin
      host_q[c].delete();
      outstanding[c] = 0;
      ctx_busy[c] = 1'b0;
    end
    release_q[0].delete();
    release_q[1].delete();
    for (int t = 0; t < int'(Tags); t++) tag_busy[t] = 1'b0;
  endfunction

  // Pieces taken by the engines
  task automatic take_piece(int c, sgl_piece_t got);
    int t;
    exp_piece_t want;
    t = int'(got.tag);
    if (!tag_busy[t]) begin
      $error("ctx %0d: piece of tag %0d that is not in flight", c, t);
      errors++;
      return;
    end
    if (ctx_busy[c] && ctx_tag[c] != t) begin
      $error("ctx %0d: piece of tag %0d inside the task of tag %0d", c, t, ctx_tag[c]);
      errors++;
    end
    ctx_busy[c] = 1'b1;
    ctx_tag[c]  = t;
    if (got.ns != tag_req[t].rec.ns || got.op != tag_req[t].op ||
        got.buf_id != tag_req[t].buf_id) begin
      $error("tag %0d: piece carries the wrong ns, op or buffer", t);
      errors++;
    end
    pieces_total++;
    if (got.error) begin
      if (!got.last || got.status != tag_status[t] || tag_taken[t] != tag_pieces[t].size()) begin
        $error("tag %0d: error mark status %h after %0d pieces, expected status %h after %0d", t,
               got.status, tag_taken[t], tag_status[t], tag_pieces[t].size());
        errors++;
      end
    end else if (tag_taken[t] >= tag_pieces[t].size()) begin
      $error("tag %0d: piece %0d beyond the %0d expected (status %h)", t, tag_taken[t],
             tag_pieces[t].size(), tag_status[t]);
      errors++;
    end else begin
      want = tag_pieces[t][tag_taken[t]];
      if ((!want.bucket && got.addr != want.addr) || int'(got.length) != want.length ||
          int'(got.buf_offset) != want.buf_offset || got.bucket != want.bucket ||
          got.last != want.last || got.status != StsSuccess) begin
        $error(
            "tag %0d piece %0d: got addr %h len %0d buf %0d bucket %0d last %0d, want addr %h len %0d buf %0d bucket %0d last %0d",
            t, tag_taken[t], got.addr, got.length, got.buf_offset, got.bucket, got.last, want.addr,
            want.length, want.buf_offset, want.bucket, want.last);
        errors++;
      end
      if (got.bucket) bucket_pieces++;
      if (!got.bucket && got.addr[11:0] == 12'd0 && tag_taken[t] != 0) split_pieces++;
      tag_taken[t]++;
    end
    if (got.last) begin
      if (!got.error && tag_status[t] != StsSuccess) begin
        $error("tag %0d: ended without the expected error %h", t, tag_status[t]);
        errors++;
      end
      // No list read of the context may be outstanding once its task can end
      if (outstanding[c] != 0 || (ar_valid && ar.id == SglListFirstId + HostIdW'(c))) begin
        $error("ctx %0d: last piece of tag %0d taken with list reads outstanding", c, t);
        errors++;
      end
      release_q[got.op==DmaToBuffer?0 : 1].push_back('{cycle + urand(1, release_delay_max), c});
      last_done_cycle[int'(got.ns)] = cycle;
      done_per_ns[int'(got.ns)]++;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // A request queued during reset is offered from the first cycle after it
      req_valid     <= send_q.size() != 0;
      req           <= (send_q.size() != 0) ? send_q[0] : '0;
      piece_ready   <= '0;
      release_valid <= '0;
      release_ctx   <= '{default: '0};
      ar_ready      <= 1'b0;
      r_valid       <= 1'b0;
      r             <= '0;
    end else begin
      // Requests, held until taken
      if (req_valid && req_ready) begin
        void'(send_q.pop_front());
        req_valid <= 1'b0;
      end
      if ((!req_valid || req_ready) && send_q.size() != 0 && !chance(req_gap_pct)) begin
        req_valid <= 1'b1;
        req <= send_q[0];
      end

      // Pieces and releases
      for (int c = 0; c < int'(Ctxs); c++) begin
        if (piece_valid[c] && piece_ready[c]) take_piece(c, piece[c]);
      end
      for (int port = 0; port < 2; port++) begin
        release_valid[port] <= 1'b0;
        if (release_q[port].size() != 0 && release_q[port][0].due <= cycle) begin
          release_t one;
          one = release_q[port].pop_front();
          release_valid[port] <= 1'b1;
          release_ctx[port]   <= sgl_ctx_t'(one.ctx);
          ctx_busy[one.ctx] = 1'b0;
          tag_busy[ctx_tag[one.ctx]] = 1'b0;
          tasks_done++;
        end
      end
      for (int c = 0; c < int'(Ctxs); c++) begin
        // While a namespace is blocked, ready is raised only for a piece seen
        // to belong to another one
        if (any_blocked)
          piece_ready[c] <= chance(
              piece_ready_pct
          ) && piece_valid[c] && !block_ns[int'(piece[c].ns)];
        else piece_ready[c] <= chance(piece_ready_pct);
      end

      // List read data
      if (r_valid) outstanding[int'(r.id-SglListFirstId)]--;
      if (ar_valid && ar_ready) begin
        int c;
        int latency;
        longint due;
        c = int'(ar.id - SglListFirstId);
        list_reads++;
        if (ar.id < SglListFirstId || ar.id >= SglListFirstId + HostIdW'(Ctxs) || ar.len != 0 ||
            ar.addr[5:0] != 0) begin
          $error("bad list read id %0d addr %h len %0d", ar.id, ar.addr, ar.len);
          errors++;
        end else begin
          if (!list_beat.exists(ar.addr >> 6)) begin
            $error("list read of beat %h that holds no list", ar.addr);
            errors++;
          end
          latency = urand(latency_min, latency_max);
          if (slow_beat.exists(ar.addr >> 6)) latency = hold_latency;
          if (beat_owner.exists(ar.addr >> 6) && hold_ns[beat_owner[ar.addr>>6]]) begin
            latency = hold_latency;
            held_reads++;
          end
          due = cycle + latency;
          if (host_q[c].size() != 0 && host_q[c][$].due >= due) due = host_q[c][$].due + 1;
          host_q[c].push_back('{ar.addr, due});
          outstanding[c]++;
        end
      end
      ar_ready <= chance(ar_ready_pct);
      r_valid  <= 1'b0;
      begin
        int ready_ids[$];
        ready_ids.delete();
        for (int c = 0; c < int'(Ctxs); c++) begin
          if (host_q[c].size() != 0 && host_q[c][0].due <= cycle) ready_ids.push_back(c);
        end
        if (ready_ids.size() != 0) begin
          int c;
          host_read_t one;
          haxi_r_t beat;
          c = ready_ids[urand(0, ready_ids.size()-1)];
          one = host_q[c].pop_front();
          beat = '0;
          beat.id = SglListFirstId + HostIdW'(c);
          for (int b = 0; b < 64; b++) beat.data[8*b+:8] = mem_rd(one.addr + b);
          beat.resp = error_beat.exists(one.addr >> 6) ? 2'b10 : 2'b00;
          beat.last = 1'b1;
          r_valid <= 1'b1;
          r <= beat;
          if (beat_owner.exists(
                  one.addr >> 6
              ) && hold_ns[beat_owner[one.addr>>6]] && first_held_return < 0)
            first_held_return = cycle;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List builder
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [3:0] desc_type;
    logic [3:0] subtype;
    longint unsigned addr;
    int unsigned length;
  } gen_desc_t;

  typedef enum int {
    CursorSgl1Data,
    CursorSgl1Segment,
    CursorInside,
    CursorOnSegment
  } cursor_kind_e;

  typedef enum int {
    MutNone,
    MutType,
    MutSubtype,
    MutDataAddr,
    MutDataLength,
    MutBucketLength,
    MutSegmentAddr,
    MutSegmentLength,
    MutSegmentZero,
    MutSegmentNotLast,
    MutSegmentInLast,
    MutBucketInRead
  } mutation_e;

  int bucket_pct = 15;

  function automatic gen_desc_t random_data(bit buckets);
    gen_desc_t desc;
    int pick;
    desc.desc_type = (buckets && chance(bucket_pct)) ? SglBitBucket : SglDataBlock;
    desc.subtype = SglSubAddress;
    desc.addr = desc.desc_type == SglBitBucket ? 64'(urand(0, 255)) : data_addr();
    pick = urand(0, 99);
    if (pick < 10) desc.length = 0;
    else if (pick < 40) desc.length = 4 * urand(1, 16);
    else if (pick < 70) desc.length = 4 * urand(16, 256);
    else desc.length = 4 * urand(256, 2048);
    return desc;
  endfunction

  // Builds a chain of segments in host memory and a cursor into it. With
  // short_list the bytes after the cursor are cut below the task length.
  task automatic make_task(int ns, dma_op_e op, int length, cursor_kind_e kind, bit short_list,
                           mutation_e mutation, output sgl_cursor_t cursor);
    gen_desc_t descs[$];
    int seg_first[$];
    int seg_count[$];
    longint unsigned seg_addr[$];
    bit seg_is_last[$];
    int segments;
    int at;
    longint unsigned avail;
    int final_index;
    bit buckets;
    bit last_pointer;

    buckets = op != DmaToBuffer;
    cursor  = '0;

    if (kind == CursorSgl1Data) begin
      gen_desc_t   one;
      int unsigned offset;
      one = random_data(buckets);
      offset = 4 * urand(0, 512);
      one.length = offset + (short_list ? length - 4 * urand(1, 100) : length + 4 * urand(0, 300));
      if (mutation != MutNone) begin
        if (mutation == MutType) one.desc_type = 4'(urand(4, 15));
        else if (mutation == MutSubtype) one.subtype = 4'(urand(1, 15));
        else if (mutation == MutDataAddr && one.desc_type == SglDataBlock)
          one.addr |= 64'(urand(1, 3));
        else if (mutation == MutDataLength) one.length += urand(1, 3);
        else if (mutation == MutBucketInRead) one.desc_type = SglBitBucket;
      end
      cursor.desc.sgl_type = one.desc_type;
      cursor.desc.subtype = one.subtype;
      cursor.desc.length = one.length;
      cursor.desc.addr = one.addr;
      cursor.offset = offset;
      cursor.seg_last = 1'b1;
      return;
    end

    // Shape
    segments = urand(kind == CursorOnSegment ? 2 : 1, 4);
    last_pointer = chance(50);
    for (int s = 0; s < segments; s++) begin
      int data_descs;
      data_descs = urand((s == segments - 1) ? 1 : 0, 6);
      seg_first.push_back(descs.size());
      for (int d = 0; d < data_descs; d++) descs.push_back(random_data(buckets));
      if (s < segments - 1) begin
        gen_desc_t pointer;
        pointer.desc_type = (s == segments - 2 && last_pointer) ? SglLastSegment : SglSegment;
        pointer.subtype = SglSubAddress;
        pointer.addr = 0;
        pointer.length = 0;
        descs.push_back(pointer);
      end
      seg_count.push_back(descs.size() - seg_first[s]);
      seg_is_last.push_back(s == segments - 1 && segments > 1 && last_pointer);
      seg_addr.push_back(list_alloc(ns, seg_count[s], chance(30)));
    end
    for (int s = 0; s < segments - 1; s++) begin
      descs[seg_first[s]+seg_count[s]-1].addr   = seg_addr[s+1];
      descs[seg_first[s]+seg_count[s]-1].length = 16 * seg_count[s+1];
    end
    final_index = descs.size() - 1;

    // Cursor
    at = -1;
    if (kind == CursorSgl1Segment) begin
      bit sgl1_last;
      sgl1_last = segments == 1 && chance(50);
      if (segments == 1) seg_is_last[0] = sgl1_last;
      cursor.desc.sgl_type = sgl1_last ? SglLastSegment : SglSegment;
      cursor.desc.length = 16 * seg_count[0];
      cursor.desc.addr = seg_addr[0];
      cursor.seg_last = 1'b1;
    end else if (kind == CursorOnSegment) begin
      int s;
      s = urand(0, segments - 2);
      at = seg_first[s] + seg_count[s] - 1;
      cursor.desc.sgl_type = descs[at].desc_type;
      cursor.desc.length = descs[at].length;
      cursor.desc.addr = descs[at].addr;
      cursor.next = seg_addr[s] + 16 * seg_count[s];
      cursor.seg_left = 0;
      cursor.seg_last = 1'b0;
    end else begin
      int s;
      int j;
      if (segments == 1) seg_is_last[0] = chance(50);
      do begin
        s  = urand(0, segments - 1);
        j  = urand(0, seg_count[s] - 1);
        at = seg_first[s] + j;
      end while (descs[at].desc_type == SglSegment || descs[at].desc_type == SglLastSegment);
      cursor.desc.sgl_type = descs[at].desc_type;
      cursor.desc.length = descs[at].length;
      cursor.desc.addr = descs[at].addr;
      // One cursor in five sits at the end of its descriptor (exhausted)
      cursor.offset = chance(20) ? descs[at].length : 4 * urand(0, descs[at].length / 4);
      cursor.next = seg_addr[s] + 16 * (j + 1);
      cursor.seg_left = SegLeftW'(seg_count[s] - j - 1);
      cursor.seg_last = seg_is_last[s];
    end

    // Bytes after the cursor, made to cover the task or to fall short
    avail = (kind == CursorInside) ? cursor.desc.length - cursor.offset : 0;
    for (int d = at + 1; d < descs.size(); d++) begin
      if (descs[d].desc_type == SglDataBlock || descs[d].desc_type == SglBitBucket)
        avail += descs[d].length;
    end
    if (!short_list && avail < length) begin
      descs[final_index].length += length - int'(avail) + 4 * urand(0, 64);
      if (at == final_index) cursor.desc.length = descs[final_index].length;
    end else if (short_list && avail >= length && at != final_index) begin
      longint unsigned cut;
      cut = avail - length + 4 * urand(1, 32);
      if (descs[final_index].length >= cut) descs[final_index].length -= int'(cut);
    end

    // One descriptor made invalid, at or after the cursor
    if (mutation != MutNone) begin
      int target;
      target = urand(at < 0 ? 0 : at, descs.size() - 1);
      case (mutation)
        MutType: descs[target].desc_type = 4'(urand(4, 15));
        MutSubtype: descs[target].subtype = 4'(urand(1, 15));
        MutDataAddr: begin
          descs[target].desc_type = SglDataBlock;
          descs[target].addr |= 64'(urand(1, 3));
          if (descs[target].length == 0) descs[target].length = 64;
        end
        MutDataLength: begin
          descs[target].desc_type = SglDataBlock;
          descs[target].length = 4 * urand(0, 64) + urand(1, 3);
        end
        MutBucketLength: begin
          descs[target].desc_type = SglBitBucket;
          descs[target].length = 4 * urand(0, 64) + urand(1, 3);
        end
        MutSegmentAddr, MutSegmentLength, MutSegmentZero: begin
          int pointer;
          pointer = -1;
          for (int d = descs.size() - 1; d >= (at < 0 ? 0 : at); d--) begin
            if (descs[d].desc_type == SglSegment || descs[d].desc_type == SglLastSegment)
              pointer = d;
          end
          if (pointer >= 0) begin
            if (mutation == MutSegmentAddr) descs[pointer].addr |= 64'(4 * urand(1, 1));
            else if (mutation == MutSegmentLength) descs[pointer].length += 4 * urand(1, 3);
            else descs[pointer].length = 0;
          end
        end
        MutSegmentNotLast: begin
          descs[target].desc_type = chance(50) ? SglSegment : SglLastSegment;
          descs[target].addr = seg_addr[segments-1];
          descs[target].length = 16 * seg_count[segments-1];
        end
        MutSegmentInLast: begin
          descs[final_index].desc_type = SglSegment;
          descs[final_index].addr = seg_addr[0];
          descs[final_index].length = 16 * seg_count[0];
        end
        MutBucketInRead: begin
          descs[target].desc_type = SglBitBucket;
          if (descs[target].length == 0) descs[target].length = 64;
        end
        default: ;
      endcase
      if (target == at) begin
        cursor.desc.sgl_type = descs[at].desc_type;
        cursor.desc.subtype = descs[at].subtype;
        cursor.desc.length = descs[at].length;
        cursor.desc.addr = descs[at].addr;
        if (cursor.offset > descs[at].length) cursor.offset = 0;
      end
    end

    // Into host memory
    for (int s = 0; s < segments; s++) begin
      for (int d = 0; d < seg_count[s]; d++) begin
        gen_desc_t one;
        one = descs[seg_first[s]+d];
        write_desc(seg_addr[s] + 16 * d, one.desc_type, one.subtype, one.length, one.addr, ns);
      end
    end
  endtask

  function automatic int random_length();
    return 512 * urand(1, 8);
  endfunction

  task automatic random_task(int ns, dma_op_e op, bit short_list, mutation_e mutation);
    sgl_cursor_t cursor;
    int length;
    int first_line;
    length = random_length();
    first_line = urand(0, (4096 - length) / 64);
    make_task(ns, op, length, cursor_kind_e'(urand(0, 3)), short_list, mutation, cursor);
    enqueue(ns, op, length, first_line, cursor);
  endtask

  function automatic dma_op_e random_op();
    int pick;
    pick = urand(0, 2);
    return pick == 0 ? DmaToBuffer : (pick == 1 ? DmaToHost : DmaZeroHost);
  endfunction

  task automatic wait_done(longint budget);
    longint start;
    start = cycle;
    while (tasks_done < tasks_sent || send_q.size() != 0 || req_valid) begin
      @(posedge clk);
      if (cycle - start > budget) begin
        $error("%0d of %0d tasks done after %0d cycles", tasks_done, tasks_sent, budget);
        errors++;
        return;
      end
    end
    repeat (5) @(posedge clk);
  endtask

  function automatic void expect_seen(status_t status, string what);
    if (!status_seen.exists(int'(status)) || status_seen[int'(status)] == 0) begin
      $error("no task of this test ended with %s", what);
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random shapes of both cursor forms, with 4 KiB splits and exhausted cursors
  task automatic test_shapes(int count);
    bucket_pct = 0;
    for (int k = 0; k < count; k++) random_task(urand(0, Ns - 1), random_op(), 1'b0, MutNone);
    wait_done(400000);
    if (status_seen.num() != 1 || !status_seen.exists(int'(StsSuccess))) begin
      $error("a task of a well-formed list did not succeed");
      errors++;
    end
    if (split_pieces == 0) begin
      $error("no piece was split at a host page boundary");
      errors++;
    end
  endtask

  // Bit Buckets in reads, and one in a host-to-buffer move
  task automatic test_buckets(int count);
    bucket_pct = 40;
    for (int k = 0; k < count; k++) begin
      random_task(urand(0, Ns - 1), chance(50) ? DmaToHost : DmaZeroHost, 1'b0, MutNone);
      if (k % 8 == 0) random_task(urand(0, Ns - 1), DmaToBuffer, 1'b0, MutBucketInRead);
    end
    wait_done(400000);
    if (bucket_pieces == 0) begin
      $error("no Bit Bucket piece was emitted");
      errors++;
    end
    expect_seen(StsSglTypeInvalid, "SGL Descriptor Type Invalid");
  endtask

  task automatic test_desc_errors(int count);
    bucket_pct = 15;
    for (int k = 0; k < count; k++) begin
      random_task(urand(0, Ns - 1), random_op(), 1'b0, mutation_e'(urand(1, 11)));
    end
    wait_done(400000);
    expect_seen(StsSglTypeInvalid, "SGL Descriptor Type Invalid");
    expect_seen(StsSglGranularity, "SGL Data Block Granularity Invalid");
    expect_seen(StsInvalidSglSegment, "Invalid SGL Segment Descriptor");
    expect_seen(StsSuccess, "success");
  endtask

  // Lists shorter than the task, and list beats answered with an AXI error
  task automatic test_short_list(int count);
    bucket_pct = 15;
    for (int k = 0; k < count; k++) random_task(urand(0, Ns - 1), random_op(), 1'b1, MutNone);
    wait_done(400000);
    expect_seen(StsDataSglLength, "Data SGL Length Invalid");
  endtask

  task automatic test_axi_errors(int count);
    bucket_pct = 15;
    for (int k = 0; k < count; k++) begin
      int ns;
      sgl_cursor_t cursor;
      int length;
      dma_op_e op;
      ns = urand(0, Ns - 1);
      op = random_op();
      length = random_length();
      make_task(ns, op, length, cursor_kind_e'(urand(1, 3)), 1'b0, MutNone, cursor);
      // Mark one beat of the list as failing before the expected result is taken
      if (chance(60)) begin
        longint unsigned beat;
        beat = (cursor.desc.sgl_type == SglSegment || cursor.desc.sgl_type == SglLastSegment) ?
            cursor.desc.addr >> 6 : cursor.next >> 6;
        error_beat[beat+urand(0, 1)] = 1'b1;
      end
      enqueue(ns, op, length, urand(0, (4096 - length) / 64), cursor);
    end
    wait_done(400000);
    expect_seen(StsDataTransferError, "Data Transfer Error");
  endtask

  // Descriptor bound: exactly SglTaskDescBound taken passes, one more fails,
  // and a segment that points back at itself ends with the count error
  task automatic test_bound();
    for (int k = 0; k < 4; k++) begin
      for (int extra = 0; extra < 2; extra++) begin
        int ns;
        int descs;
        longint unsigned at;
        sgl_cursor_t cursor;
        int length;
        ns = urand(0, Ns - 1);
        length = random_length();
        descs = SglTaskDescBound + extra;
        at = list_alloc(ns, descs, chance(50));
        for (int d = 0; d < descs - 1; d++)
        write_desc(at + 16 * d, SglDataBlock, 0, 0, data_addr(), ns);
        write_desc(at + 16 * (descs - 1), SglDataBlock, 0, length, data_addr() & ~64'hfff, ns);
        cursor = '0;
        cursor.desc.sgl_type = SglLastSegment;
        cursor.desc.length = 16 * descs;
        cursor.desc.addr = at;
        cursor.seg_last = 1'b1;
        enqueue(ns, chance(50) ? DmaToHost : DmaToBuffer, length, 0, cursor);
      end
      begin
        int ns;
        longint unsigned at;
        sgl_cursor_t cursor;
        ns = urand(0, Ns - 1);
        at = list_alloc(ns, 2, chance(50));
        write_desc(at, SglDataBlock, 0, 0, data_addr(), ns);
        write_desc(at + 16, SglSegment, 0, 32, at, ns);
        cursor = '0;
        cursor.desc.sgl_type = SglSegment;
        cursor.desc.length = 32;
        cursor.desc.addr = at;
        cursor.seg_last = 1'b1;
        enqueue(ns, random_op(), random_length(), 0, cursor);
      end
    end
    wait_done(400000);
    if (status_seen[int'(StsInvalidSglCount)] != 8 || status_seen[int'(StsSuccess)] != 4) begin
      $error("bound: %0d count errors and %0d successes, expected 8 and 4",
             status_seen[int'(StsInvalidSglCount)], status_seen[int'(StsSuccess)]);
      errors++;
    end
  endtask

  // A namespace whose list reads are held for thousands of cycles must not
  // stop the other namespaces
  task automatic test_isolation();
    int held;
    held = urand(0, Ns - 1);
    hold_ns[held] = 1'b1;
    hold_latency = 20000;
    bucket_pct = 15;
    for (int k = 0; k < 8; k++) begin
      sgl_cursor_t cursor;
      int length;
      length = random_length();
      make_task(held, DmaToHost, length, CursorSgl1Segment, 1'b0, MutNone, cursor);
      enqueue(held, DmaToHost, length, 0, cursor);
    end
    for (int k = 0; k < 80; k++) begin
      int ns;
      do ns = urand(0, Ns - 1); while (ns == held);
      random_task(ns, random_op(), 1'b0, MutNone);
    end
    wait_done(400000);
    for (int ns = 0; ns < int'(Ns); ns++) begin
      if (ns != held && last_done_cycle[ns] > first_held_return && first_held_return >= 0) begin
        $error("ns %0d finished at %0d, after the held list reads returned at %0d", ns,
               last_done_cycle[ns], first_held_return);
        errors++;
      end
    end
    if (first_held_return < 0) begin
      $error("the held namespace issued no list read");
      errors++;
    end
    begin
      longint others_done;
      others_done = 0;
      for (int ns = 0; ns < int'(Ns); ns++) begin
        if (ns != held && last_done_cycle[ns] > others_done) others_done = last_done_cycle[ns];
      end
      $display(
          "isolation: held ns %0d, first held list read returned at cycle %0d, others done by %0d",
          held, first_held_return, others_done);
    end
  endtask

  // Two namespaces whose list reads are held, with eight tasks each, must leave
  // contexts to the others, whose tasks end before the first held read returns
  task automatic test_isolation_two();
    int held_a;
    int held_b;
    int others;
    longint start;
    longint others_done;
    held_a = urand(0, Ns - 1);
    do held_b = urand(0, Ns - 1); while (held_b == held_a);
    hold_ns[held_a] = 1'b1;
    hold_ns[held_b] = 1'b1;
    hold_latency = 20000;
    bucket_pct = 15;
    start = cycle;
    for (int k = 0; k < 8; k++) begin
      sgl_cursor_t cursor;
      int length;
      length = random_length();
      make_task(held_a, DmaToHost, length, CursorSgl1Segment, 1'b0, MutNone, cursor);
      enqueue(held_a, DmaToHost, length, 0, cursor);
      length = random_length();
      make_task(held_b, DmaToHost, length, CursorSgl1Segment, 1'b0, MutNone, cursor);
      enqueue(held_b, DmaToHost, length, 0, cursor);
    end
    for (int k = 0; k < 80; k++) begin
      int ns;
      do ns = urand(0, Ns - 1); while (ns == held_a || ns == held_b);
      random_task(ns, random_op(), 1'b0, MutNone);
    end

    // Other namespaces first, bounded by the held latency
    others = 0;
    while (others < 80 && cycle - start < 2 * hold_latency) begin
      @(posedge clk);
      others = 0;
      for (int ns = 0; ns < int'(Ns); ns++) begin
        if (ns != held_a && ns != held_b) others += done_per_ns[ns];
      end
    end
    others_done = 0;
    for (int ns = 0; ns < int'(Ns); ns++) begin
      if (ns != held_a && ns != held_b && last_done_cycle[ns] > others_done)
        others_done = last_done_cycle[ns];
    end
    $display(
        "isolation_two: held ns %0d and %0d, first held list read returned at cycle %0d, %0d other tasks done by %0d",
        held_a, held_b, first_held_return, others, others_done);
    if (others < 80 || held_reads == 0 ||
        (first_held_return >= 0 && others_done >= first_held_return) ||
        others_done - start >= hold_latency) begin
      $error("other namespaces waited for the held list reads");
      errors++;
    end

    // Held lists answer at the usual latency from here on
    hold_ns[held_a] = 1'b0;
    hold_ns[held_b] = 1'b0;
    wait_done(400000);
  endtask

  // A namespace whose pieces are not taken holds exactly its cap of contexts
  task automatic test_cap();
    int capped;
    int seen;
    capped = urand(0, Ns - 1);
    block_ns[capped] = 1'b1;
    any_blocked = 1'b1;
    bucket_pct = 0;
    for (int k = 0; k < 8; k++) begin
      sgl_cursor_t cursor;
      make_task(capped, DmaToHost, 4096, CursorSgl1Data, 1'b0, MutNone, cursor);
      enqueue(capped, DmaToHost, 4096, 0, cursor);
    end
    repeat (200) @(posedge clk);
    for (int k = 0; k < 60; k++) begin
      int ns;
      do ns = urand(0, Ns - 1); while (ns == capped);
      random_task(ns, random_op(), 1'b0, MutNone);
    end
    for (int wait_cycles = 0; wait_cycles < 40000 && tasks_done < 60; wait_cycles++) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    seen = 0;
    for (int c = 0; c < int'(Ctxs); c++) begin
      if (piece_valid[c] && int'(piece[c].ns) == capped) seen++;
    end
    if (seen != int'(CtxPerNs)) begin
      $error("capped namespace offers pieces on %0d contexts, expected %0d", seen, CtxPerNs);
      errors++;
    end
    if (tasks_done != 60) begin
      $error("%0d of the 60 other tasks done while one namespace was blocked", tasks_done);
      errors++;
    end
    block_ns[capped] = 1'b0;
    any_blocked = 1'b0;
    wait_done(400000);
  endtask

  // A failing list beat while a read-ahead beat is still out: the error mark
  // waits for it
  task automatic test_error_drain(int count);
    hold_latency = 1500;
    for (int k = 0; k < count; k++) begin
      int ns;
      longint unsigned at;
      sgl_cursor_t cursor;
      int length;
      bit fail_ahead;
      ns = urand(0, Ns - 1);
      length = random_length();
      fail_ahead = chance(30);
      at = list_alloc(ns, 12, 1'b1);
      for (int d = 0; d < 12; d++) begin
        write_desc(at + 16 * d, SglDataBlock, 0, fail_ahead ? length : 4 * urand(1, 16),
                   data_addr(), ns);
      end
      // Beat 1 fails and beat 2 is slow; with fail_ahead only the unneeded
      // beat 2 fails
      if (fail_ahead) error_beat[(at>>6)+2] = 1'b1;
      else error_beat[(at>>6)+1] = 1'b1;
      slow_beat[(at>>6)+2] = 1'b1;
      cursor = '0;
      cursor.desc.sgl_type = SglDataBlock;
      cursor.desc.length = 64;
      cursor.desc.addr = data_addr() & ~64'hfff;
      cursor.next = at + 64;
      cursor.seg_left = 8;
      cursor.seg_last = 1'b1;
      enqueue(ns, random_op(), length, 0, cursor);
    end
    wait_done(400000);
    expect_seen(StsDataTransferError, "Data Transfer Error");
    expect_seen(StsSuccess, "success");
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset
  task automatic test_reset();
    bucket_pct = 15;
    for (int round = 0; round < 3; round++) begin
      sgl_cursor_t cursor;
      int length;
      for (int k = 0; k < 40; k++) random_task(urand(0, Ns - 1), random_op(), 1'b0, MutNone);
      repeat (urand(50, 800)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      model_clear();
      tasks_sent = 0;
      tasks_done = 0;
      length = random_length();
      make_task(3, DmaToHost, length, CursorSgl1Segment, 1'b0, MutNone, cursor);
      enqueue(3, DmaToHost, length, 0, cursor);
      @(negedge clk);
      rst_n = 1'b1;
      wait_done(100000);
      if (!idle) begin
        $error("idle low after the request that followed reset");
        errors++;
      end
    end
  endtask

  // Pieces per cycle with a fast host, and the cost of a dependent list beat
  task automatic test_throughput();
    longint start;
    int pieces_before;
    ar_ready_pct = 100;
    piece_ready_pct = 100;
    latency_min = 20;
    latency_max = 20;
    release_delay_max = 1;
    req_gap_pct = 0;
    // Lists of 64-byte Data Blocks, 64 pieces a task
    for (int k = 0; k < 48; k++) begin
      int ns;
      longint unsigned at;
      sgl_cursor_t cursor;
      ns = k % 8;
      at = list_alloc(ns, 64, 1'b1);
      for (int d = 0; d < 64; d++)
      write_desc(at + 16 * d, SglDataBlock, 0, 64, data_addr() & ~64'h3f, ns);
      cursor = '0;
      cursor.desc.sgl_type = SglLastSegment;
      cursor.desc.length = 16 * 64;
      cursor.desc.addr = at;
      cursor.seg_last = 1'b1;
      enqueue(ns, DmaToHost, 4096, 0, cursor);
    end
    start = cycle;
    pieces_before = pieces_total;
    wait_done(100000);
    $display("throughput: %0d pieces in %0d cycles, %0.3f pieces per cycle",
             pieces_total - pieces_before, cycle - start,
             real'(pieces_total - pieces_before) / real'(cycle - start - 5));
    // One task whose every beat holds one 64-byte Data Block and a Segment to
    // the next beat, so each beat waits for the one before
    begin
      longint unsigned at[$];
      sgl_cursor_t cursor;
      for (int b = 0; b < 64; b++) at.push_back(list_alloc(0, 2, 1'b1));
      for (int b = 0; b < 64; b++) begin
        write_desc(at[b], SglDataBlock, 0, 64, data_addr() & ~64'h3f, 0);
        if (b < 63) write_desc(at[b] + 16, SglSegment, 0, 32, at[b+1], 0);
      end
      cursor = '0;
      cursor.desc.sgl_type = SglSegment;
      cursor.desc.length = 32;
      cursor.desc.addr = at[0];
      cursor.seg_last = 1'b1;
      start = cycle;
      enqueue(0, DmaToHost, 4096, 0, cursor);
      wait_done(100000);
      $display("dependent beats: 64 beats in %0d cycles, %0.1f cycles a beat at host latency %0d",
               cycle - start - 5, real'(cycle - start - 5) / 64.0, latency_min);
    end
  endtask

  // Trace of the ports with +trace
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && req_valid && req_ready)
      $display(
          "%0d REQ tag %0d ns %0d op %0d len %0d line %0d desc %h off %0d next %h left %0d last %0d",
          cycle,
          req.tag,
          req.rec.ns,
          req.op,
          req.rec.length,
          req.rec.first_line,
          req.rec.cursor.desc,
          req.rec.cursor.offset,
          req.rec.cursor.next,
          req.rec.cursor.seg_left,
          req.rec.cursor.seg_last
      );
    if (trace && ar_valid && ar_ready) $display("%0d AR id %0d addr %h", cycle, ar.id, ar.addr);
    if (trace && r_valid) $display("%0d R id %0d resp %0d", cycle, r.id, r.resp);
    for (int c = 0; c < int'(Ctxs); c++) begin
      if (trace && piece_valid[c])
        $display(
            "%0d PIECE ctx %0d ready %0d tag %0d addr %h len %0d buf %0d bucket %0d last %0d error %0d status %h",
            cycle,
            c,
            piece_ready[c],
            piece[c].tag,
            piece[c].addr,
            piece[c].length,
            piece[c].buf_offset,
            piece[c].bucket,
            piece[c].last,
            piece[c].error,
            piece[c].status
        );
    end
    for (int port = 0; port < 2; port++) begin
      if (trace && release_valid[port])
        $display("%0d RELEASE port %0d ctx %0d", cycle, port, release_ctx[port]);
    end
  end

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = Watchdog;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test did not end after %0d cycles", limit);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "shapes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int ns = 0; ns < int'(Ns); ns++) begin
      list_ptr[ns] = 64'h0000_1000_0000_0000 + (64'(ns) << 32);
      hold_ns[ns] = 1'b0;
      block_ns[ns] = 1'b0;
      last_done_cycle[ns] = 0;
      done_per_ns[ns] = 0;
    end
    model_clear();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "shapes": test_shapes(300);
      "buckets": test_buckets(150);
      "desc_errors": test_desc_errors(300);
      "short_list": test_short_list(150);
      "axi_errors": test_axi_errors(150);
      "bound": test_bound();
      "isolation": test_isolation();
      "isolation_two": test_isolation_two();
      "cap": test_cap();
      "error_drain": test_error_drain(40);
      "reset": test_reset();
      "throughput": test_throughput();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (20) @(posedge clk);
    if (!idle) begin
      $error("idle low after the test");
      errors++;
    end
    $display("%s: %0d tasks, %0d pieces, %0d bucket pieces, %0d page splits, %0d list reads",
             test_name, tasks_sent, pieces_total, bucket_pieces, split_pieces, list_reads);
    foreach (status_seen[status]) $display("  status %h: %0d tasks", status, status_seen[status]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
