// Host NVMe driver: queues in host memory, PRPs, doorbells, CQE and interrupt checks

typedef class cbg_scoreboard;

class cbg_host_sq;
  int unsigned qid;
  longint unsigned base;
  int unsigned entries;
  int unsigned cqid;
  int unsigned tail;
  int unsigned rung_tail;
  int unsigned head;
  bit enabled;
endclass

class cbg_host_cq;
  int unsigned qid;
  longint unsigned base;
  int unsigned entries;
  int unsigned vector;
  bit irq;
  int unsigned head;
  bit phase;
  bit enabled;
  longint unsigned written;
  longint unsigned consumed;

  // AW cycle of the write that made each entry visible
  longint unsigned issued[int unsigned];

  // Coalescing as written to the CQ table: count + 1 CQEs or time x 256 cycles
  int unsigned coalesce_count;
  int unsigned coalesce_time;

  // Cycles at which CQEs became visible. `unsignalled` loses every CQE
  // written before a request of the vector is taken. `arrivals` keeps the
  // CQEs from the oldest one that may still be unsignalled in the CQ's own
  // count and timer, and `starts` holds every index (counted from the first
  // CQE ever) at which that count may begin. A request that was due on
  // another CQ of the vector leaves both readings open.
  longint unsigned unsignalled[$];
  longint unsigned arrivals[$];
  longint unsigned arrivals_base;
  longint unsigned starts[$];
endclass

class cbg_host_nvme extends cbg_write_listener;
  cbg_host_mem mem;
  cbg_axil_master bar;
  cbg_rng rng;
  cbg_scoreboard sb;
  cbg_host_axi axi;

  cbg_host_sq sqs[int unsigned];
  cbg_host_cq cqs[int unsigned];
  cbg_host_cmd outstanding[int unsigned][int unsigned];
  int unsigned next_cid[int unsigned];
  semaphore submit_lock[int unsigned];

  // Knobs
  int unsigned zero_offset_percent = 50;
  int unsigned short_list_percent = 30;
  int unsigned doorbell_batch_percent = 0;
  int unsigned cq_doorbell_delay = 0;
  int unsigned cq_poll_gap = 0;

  // Cycles allowed from a due CQE to its MSI-X request. An early request is
  // an error unless strict_early is cleared.
  int unsigned irq_slack = 16;
  bit strict_early = 1;
  int unsigned late_interrupts;
  longint unsigned msix_port_busy;
  int unsigned early_interrupts;

  // Interrupt accounting per vector
  longint unsigned visible_cqes[int unsigned];
  longint unsigned interrupts[int unsigned];
  longint unsigned last_visible[int unsigned];
  longint unsigned last_interrupt[int unsigned];
  int unsigned errors;
  int unsigned cq_wraps;
  int unsigned split_windows;
  int unsigned chained_lists;
  int unsigned list_offsets;

  // SGL shapes: percentages of tiny (4 to 64 bytes) and page-sized blocks,
  // zero-length blocks, Bit Buckets in reads, bytes described past the
  // transfer and SGL1 as a Data Block where the layout allows
  int unsigned sgl_tiny_percent = 20;
  int unsigned sgl_page_percent = 30;
  int unsigned sgl_zero_percent = 5;
  int unsigned sgl_bucket_percent = 10;
  int unsigned sgl_excess_percent = 30;
  int unsigned sgl_data_block_percent = 50;
  int unsigned sgl_last_segment_percent = 70;
  int unsigned sgl_segment_max = 12;
  string sgl_shape = "random";
  int unsigned sgl_blocks;
  int unsigned sgl_buckets;
  int unsigned sgl_segments;
  int unsigned sgl_zero_blocks;
  int unsigned sgl_straddles;
  int unsigned guard_errors;

  // Host writes must land in a CQ or a read's own data pages or blocks
  bit check_targets;
  logic [63:0] writable[longint unsigned];
  int unsigned stray_writes;

  // Per-command memory arena of the SGL builder
  local longint unsigned arena_next;
  local longint unsigned arena_end;

  // Successful reads and writes per namespace, for the performance tests
  longint unsigned completed_cmds[int unsigned];
  longint unsigned completed_bytes[int unsigned];

  function new(cbg_host_mem mem, cbg_axil_master bar, cbg_rng rng);
    this.mem = mem;
    this.bar = bar;
    this.rng = rng;
  endfunction

  // Host side state is dropped with the controller
  function void reset();
    submit_lock.delete();
    sqs.delete();
    cqs.delete();
    outstanding.delete();
    visible_cqes.delete();
    interrupts.delete();
    last_visible.delete();
    last_interrupt.delete();
  endfunction

  function void add_cq(int unsigned qid, int unsigned entries, int unsigned vector, bit irq);
    cbg_host_cq cq = new();
    cq.qid = qid;
    cq.entries = entries;
    cq.vector = vector;
    cq.irq = irq;
    cq.phase = 1;
    cq.base = mem.alloc_page();
    for (int page = 1; page < (entries * 16 + 4095) / 4096; page++) void'(mem.alloc_page());
    for (int i = 0; i < entries; i++) begin
      mem.write_qword(cq.base + 16 * i, '0);
      mem.write_qword(cq.base + 16 * i + 8, '0);
    end
    cqs[qid] = cq;
  endfunction

  function void add_sq(int unsigned qid, int unsigned entries, int unsigned cqid);
    cbg_host_sq sq = new();
    sq.qid = qid;
    sq.entries = entries;
    sq.cqid = cqid;
    sq.base = mem.alloc_page();
    for (int page = 1; page < (entries * 64 + 4095) / 4096; page++) void'(mem.alloc_page());
    sqs[qid] = sq;
    submit_lock[qid] = new(1);
    if (!next_cid.exists(qid)) next_cid[qid] = rng.range(0, 65535);
  endfunction

  function void set_coalescing(int unsigned qid, int unsigned count, int unsigned time_units);
    cqs[qid].coalesce_count = count;
    cqs[qid].coalesce_time  = time_units;
  endfunction

  function void enable_queues(int unsigned sqid);
    sqs[sqid].enabled = 1;
    cqs[sqs[sqid].cqid].enabled = 1;
  endfunction

  // PRP1, PRP2 and list pages for a transfer of cmd.bytes
  function void build_prps(cbg_host_cmd cmd);
    int unsigned page_count;
    longint unsigned entries[$];
    longint unsigned list_addr;
    int unsigned remaining;
    cmd.offset = rng.chance(zero_offset_percent) ? 0 : 4 * rng.range(1, 1023);
    page_count = int'((cmd.offset + cmd.bytes + 4095) / 4096);
    cmd.pages.delete();
    for (int i = 0; i < page_count; i++) cmd.pages.push_back(mem.alloc_page());
    cmd.prp1 = cmd.pages[0] + cmd.offset;
    cmd.prp2 = 0;
    if (page_count == 2) cmd.prp2 = cmd.pages[1];
    if (page_count <= 2) return;

    // The first list page may start at any qword; a short tail forces chaining
    for (int i = 1; i < page_count; i++) entries.push_back(cmd.pages[i]);
    cmd.list_pages.push_back(mem.alloc_page());
    if (rng.chance(short_list_percent)) list_addr = cmd.list_pages[0] + 4096 - 8 * rng.range(2, 4);
    else list_addr = cmd.list_pages[0] + (rng.chance(50) ? 0 : 8 * rng.range(1, 400));
    cmd.prp2 = list_addr;
    if (list_addr % 4096 != 0) list_offsets++;
    remaining = entries.size();
    while (remaining > 0) begin
      int unsigned slots = (4096 - int'(list_addr % 4096)) / 8;
      if (remaining <= slots) begin
        for (int i = 0; i < remaining; i++) mem.write_qword(list_addr + 8 * i, entries.pop_front());
        remaining = 0;
      end else begin
        longint unsigned next_list = mem.alloc_page();
        for (int i = 0; i < slots - 1; i++) mem.write_qword(list_addr + 8 * i, entries.pop_front());
        mem.write_qword(list_addr + 8 * (slots - 1), next_list);
        cmd.list_pages.push_back(next_list);
        chained_lists++;
        list_addr = next_list;
        remaining = entries.size();
      end
    end
  endfunction

  // Transfer bytes from `position` into host memory, split at page and
  // block ends; Bit Bucket bytes are dropped
  function void put_transfer(cbg_host_cmd cmd, longint unsigned position, cbg_pkg::line_t data,
                             int unsigned count);
    bit split = 0;
    while (count > 0) begin
      int unsigned room = cmd.page_room(position);
      int unsigned piece = room < count ? room : count;
      if (!cmd.in_bucket(position)) mem.write_window(cmd.host_addr(position), data, piece);
      data = data >> (8 * piece);
      position += piece;
      count -= piece;
      if (count > 0) split = 1;
    end
    if (split) split_windows++;
  endfunction

  // Transfer bytes back from host memory; `mask` marks the bytes that are
  // not in a Bit Bucket
  function cbg_pkg::line_t get_transfer(cbg_host_cmd cmd, longint unsigned position,
                                        int unsigned count, output logic [63:0] mask);
    cbg_pkg::line_t data = '0;
    int unsigned done = 0;
    mask = '0;
    while (done < count) begin
      int unsigned room = cmd.page_room(position);
      int unsigned piece = room < count - done ? room : count - done;
      if (!cmd.in_bucket(position)) begin
        cbg_pkg::line_t part = mem.read_window(cmd.host_addr(position), piece);
        data |= part << (8 * done);
        for (int unsigned i = 0; i < piece; i++) mask[done+i] = 1;
      end
      position += piece;
      done += piece;
    end
    return data;
  endfunction

  // Command data into the host pages or blocks. In the 512-byte format
  // content[i] is the whole new content of the i-th chunk touched, and only
  // the command's own sectors are sent.
  function void write_data(cbg_host_cmd cmd);
    int unsigned lines_per_lba = cmd.lba_bytes / 64;
    for (int lba = 0; lba <= cmd.nlb; lba++) begin
      longint unsigned absolute = cmd.slba + lba;
      int unsigned chunk = cmd.lba_bytes == 4096 ? lba : int'(absolute / 8 - cmd.slba / 8);
      int unsigned first_line = cmd.lba_bytes == 4096 ? 0 : int'(absolute % 8) * 8;
      for (int line = 0; line < lines_per_lba; line++) begin
        longint unsigned position = 64'(lba) * cmd.lba_bytes + 64 * line;
        put_transfer(cmd, position, content_line(cmd.content[chunk], first_line + line), 64);
      end
    end
  endfunction

  function cbg_pkg::line_t read_chunk_line(cbg_host_cmd cmd, int unsigned chunk, int unsigned line);
    logic [63:0] mask;
    return get_transfer(cmd, 64'(chunk) * 4096 + 64 * line, 64, mask);
  endfunction

  // SGL builder

  // Arena space of `bytes` at `align`, after a guard gap of 4 to 64 bytes
  function longint unsigned arena_alloc(cbg_host_cmd cmd, longint unsigned bytes,
                                        int unsigned align);
    longint unsigned gap_start;
    longint unsigned addr;
    if (arena_end == 0 || arena_next + bytes + 256 > arena_end) begin
      longint unsigned size = bytes + 5120 > 12288 ? bytes + 5120 : 12288;
      close_arena(cmd);
      arena_next = mem.alloc_span(size);
      arena_end  = arena_next + size;
      cmd.spans.push_back(cbg_host_range::of(arena_next, size));
      if (rng.chance(50)) arena_next += 4 * rng.range(0, 1023);
    end
    gap_start = arena_next;
    addr = arena_next + 4 * rng.range(1, 16);
    addr = (addr + align - 1) / align * align;
    add_guard(cmd, gap_start, addr - gap_start);
    arena_next = addr + bytes;
    if (addr / 4096 != (addr + bytes - 1) / 4096) sgl_straddles++;
    return addr;
  endfunction

  function void close_arena(cbg_host_cmd cmd);
    if (arena_end != 0)
      add_guard(cmd, arena_next, arena_end - arena_next < 64 ? arena_end - arena_next : 64);
    arena_end = 0;
  endfunction

  function void add_guard(cbg_host_cmd cmd, longint unsigned addr, longint unsigned length);
    if (length == 0) return;
    mem.fill_bytes(addr, length, cmd.guard_pattern ^ addr);
    cmd.guards.push_back(cbg_host_range::of(addr, length));
  endfunction

  function longint unsigned block_length(longint unsigned left, string shape);
    longint unsigned length;
    if (shape == "one_per_segment") length = 64;
    else if (rng.chance(sgl_tiny_percent)) length = 4 * rng.range(1, 16);
    else if (rng.chance(sgl_page_percent)) length = 4096 * rng.range(1, 2);
    else length = 4 * rng.range(1, 2048);
    return length < left ? length : left;
  endfunction

  // Data Blocks (and Bit Buckets in reads) over `xfer` bytes, written into
  // host memory as SGL1 and a chain of segments
  function void build_sgl(cbg_host_cmd cmd, longint unsigned xfer, bit no_bucket);
    logic [127:0] descs[$];
    int unsigned sizes[$];
    longint unsigned seg_addrs[$];
    longint unsigned left = xfer;
    int unsigned taken = 0;
    bit last_kind;
    string shape = cmd.sgl_shape != "" ? cmd.sgl_shape : sgl_shape;
    begin_sgl(cmd);

    // Planned blocks
    foreach (cmd.plan_lengths[i]) begin
      longint unsigned length = cmd.plan_lengths[i];
      longint unsigned used = length < left ? length : left;
      if (cmd.plan_buckets[i]) begin
        descs.push_back(cbg_sgl_ref::make(cbg_pkg::SglBitBucket, 0, length));
        if (used > 0) cmd.add_extent(0, used, 1);
        sgl_buckets++;
      end else if (length == 0) begin
        descs.push_back(cbg_sgl_ref::make(cbg_pkg::SglDataBlock, 4 * rng.range(0, 1 << 20), 0));
        sgl_zero_blocks++;
      end else begin
        longint unsigned addr = arena_alloc(cmd, length, 4);
        descs.push_back(cbg_sgl_ref::make(cbg_pkg::SglDataBlock, addr, length));
        if (used > 0) cmd.add_extent(addr, used, 0);
        if (used > 0) cmd.blocks.push_back(cbg_host_range::of(addr, used));
        if (used < length) add_guard(cmd, addr + used, length - used);
        sgl_blocks++;
      end
      left -= used;
    end
    if (cmd.plan_lengths.size() > 0) begin
      shape = "planned";

      // Bytes the plan leaves out are kept out of host memory
      if (left > 0) cmd.add_extent(0, left, 1);
    end

    // Blocks
    while (left > 0 && cmd.plan_lengths.size() == 0) begin
      longint unsigned length = shape inside {"data_block", "last_segment_of_one"} ? left :
          shape == "last_segment_of_two" ? (left > 4096 ? left - 2048 : left / 2 / 4 * 4) :
          block_length(
          left, shape
      );
      longint unsigned extra = 0;
      bit bucket = !no_bucket && rng.chance(sgl_bucket_percent);
      if (length == 0) length = left;
      if (length == left && rng.chance(sgl_excess_percent)) extra = 4 * rng.range(1, 64);
      if (shape == "random" && rng.chance(sgl_zero_percent)) begin
        descs.push_back(cbg_sgl_ref::make(
                        rng.chance(
                            50
                        ) || no_bucket ? cbg_pkg::SglDataBlock : cbg_pkg::SglBitBucket,
                        4 * rng.range(
                            0, 1 << 20
                        ),
                        0
                        ));
        sgl_zero_blocks++;
      end
      if (bucket) begin
        descs.push_back(cbg_sgl_ref::make(cbg_pkg::SglBitBucket, 0, length + extra));
        cmd.add_extent(0, length, 1);
        sgl_buckets++;
      end else begin
        longint unsigned addr = arena_alloc(cmd, length + extra, 4);
        descs.push_back(cbg_sgl_ref::make(cbg_pkg::SglDataBlock, addr, length + extra));
        cmd.add_extent(addr, length, 0);
        cmd.blocks.push_back(cbg_host_range::of(addr, length));
        if (extra > 0) add_guard(cmd, addr + length, extra);
        sgl_blocks++;
      end
      left -= length;
    end

    // Descriptors described past the transfer
    if (shape == "random" && rng.chance(sgl_excess_percent)) begin
      for (int i = rng.range(1, 3); i > 0; i--) begin
        longint unsigned length = 4 * rng.range(1, 32);
        longint unsigned addr = arena_alloc(cmd, length, 4);
        add_guard(cmd, addr, length);
        descs.push_back(cbg_sgl_ref::make(cbg_pkg::SglDataBlock, addr, length));
      end
    end

    if (descs.size() == 1 && (shape == "data_block" || (shape == "planned" && cmd.plan_per_segment == 0) ||
                              (shape == "random" && rng.chance(
            sgl_data_block_percent
        )))) begin
      cmd.sgl1 = descs[0];
      cmd.sgl_summary = "data block";
    end else begin
      // Segments of 1 to sgl_segment_max - 1 descriptors, each but the last
      // closed by a pointer to the next
      while (taken < descs.size()) begin
        int unsigned count = shape == "planned" ? (cmd.plan_per_segment == 0 ? descs.size() :
                                                   cmd.plan_per_segment) :
            shape == "one_per_segment" ? 1 :
            shape inside {"last_segment_of_one", "last_segment_of_two"} ? descs.size() :
            rng.range(
            1, sgl_segment_max - 1
        );
        if (taken + count > descs.size()) count = descs.size() - taken;
        sizes.push_back(count);
        taken += count;
      end
      foreach (sizes[i]) begin
        int unsigned entries = sizes[i] + (i + 1 < sizes.size() ? 1 : 0);
        seg_addrs.push_back(arena_alloc(cmd, 16 * entries, rng.chance(50) ? 8 : 64));
      end
      last_kind = shape != "random" || rng.chance(sgl_last_segment_percent);
      taken = 0;
      foreach (sizes[i]) begin
        longint unsigned addr = seg_addrs[i];
        int unsigned entries = sizes[i] + (i + 1 < sizes.size() ? 1 : 0);
        for (int d = 0; d < sizes[i]; d++) write_desc(addr + 16 * d, descs[taken+d]);
        taken += sizes[i];
        if (i + 1 < sizes.size()) begin
          int unsigned next_entries = sizes[i+1] + (i + 2 < sizes.size() ? 1 : 0);
          write_desc(addr + 16 * sizes[i], cbg_sgl_ref::make(
                     i + 2 == sizes.size() && last_kind ? cbg_pkg::SglLastSegment :
                         cbg_pkg::SglSegment,
                     seg_addrs[i+1],
                     16 * next_entries
                     ));
        end
        cmd.segments.push_back(cbg_host_range::of(addr, 16 * entries));
        sgl_segments++;
      end
      cmd.sgl1 = cbg_sgl_ref::make(
          sizes.size() == 1 && last_kind ? cbg_pkg::SglLastSegment : cbg_pkg::SglSegment,
          seg_addrs[0],
          16 * (sizes[0] + (sizes.size() > 1 ? 1 : 0))
      );
      cmd.sgl_summary = $sformatf("%0d descriptors in %0d segments", descs.size(), sizes.size());
    end
    end_sgl(cmd);
  endfunction

  function void begin_sgl(cbg_host_cmd cmd);
    cmd.guard_pattern = mix64(64'(cmd.serial) ^ 64'h5a5a_0000);
    cmd.extents.delete();
    cmd.extent_start.delete();
    arena_end = 0;
  endfunction

  function void end_sgl(cbg_host_cmd cmd);
    close_arena(cmd);
    cmd.prp1 = cmd.sgl1[63:0];
    cmd.prp2 = cmd.sgl1[127:64];
  endfunction

  function void write_desc(longint unsigned addr, logic [127:0] raw);
    mem.write_qword(addr, raw[63:0]);
    mem.write_qword(addr + 8, raw[127:64]);
  endfunction

  // Bytes of a command's transfer and of its first task
  function longint unsigned transfer_bytes(cbg_host_cmd cmd);
    if (cmd.opcode == cbg_pkg::OpcDsm) return 16 * (64'(cmd.cdw10[7:0]) + 1);
    return 64'(cmd.nlb + 1) * cmd.lba_bytes;
  endfunction

  function longint unsigned first_task_bytes(cbg_host_cmd cmd);
    longint unsigned xfer = transfer_bytes(cmd);
    longint unsigned first;
    if (cmd.opcode == cbg_pkg::OpcDsm || cmd.lba_bytes == 4096) return xfer < 4096 ? xfer : 4096;
    first = 512 * (8 - cmd.slba % 8);
    return first < xfer ? first : xfer;
  endfunction

  // Guard bytes after a command: every one unchanged
  function void check_guards(cbg_host_cmd cmd);
    foreach (cmd.guards[i]) begin
      longint offset = mem.check_bytes(
          cmd.guards[i].addr, cmd.guards[i].length, cmd.guard_pattern ^ cmd.guards[i].addr
      );
      if (offset >= 0) begin
        $error("host: %s changed guard byte at %h (%0d guard bytes from %h)", cmd.describe(),
               cmd.guards[i].addr + offset, cmd.guards[i].length, cmd.guards[i].addr);
        guard_errors++;
        errors++;
        return;
      end
    end
  endfunction

  function void mark_writable(longint unsigned addr, longint unsigned length, bit set);
    for (longint unsigned byte_addr = addr; byte_addr < addr + length;) begin
      longint unsigned line = byte_addr >> 6;
      int unsigned first = int'(byte_addr % 64);
      int unsigned count = 64 - first;
      logic [63:0] mask;
      if (byte_addr + count > addr + length) count = int'(addr + length - byte_addr);
      mask = ((count == 64 ? 65'(0) : 65'(1) << count) - 1) << first;
      if (!writable.exists(line)) writable[line] = '0;
      if (set) writable[line] |= mask;
      else writable[line] &= ~mask;
      if (writable[line] == 0) writable.delete(line);
      byte_addr += count;
    end
  endfunction

  function void mark_read_targets(cbg_host_cmd cmd, bit set);
    if (!check_targets || !cmd.is_read() || cmd.admin) return;
    if (cmd.has_sgl_layout()) begin
      foreach (cmd.extents[i]) begin
        if (!cmd.extents[i].bucket) mark_writable(cmd.extents[i].addr, cmd.extents[i].length, set);
      end
      foreach (cmd.spares[i]) mark_writable(cmd.spares[i].addr, cmd.spares[i].length, set);
    end else begin
      foreach (cmd.pages[i]) mark_writable(cmd.pages[i], 4096, set);
    end
  endfunction

  function void release_pages(cbg_host_cmd cmd);
    mark_read_targets(cmd, 0);
    foreach (cmd.pages[i]) mem.free_page(cmd.pages[i]);
    foreach (cmd.list_pages[i]) mem.free_page(cmd.list_pages[i]);
    foreach (cmd.spans[i]) begin
      for (
          longint unsigned page = cmd.spans[i].addr & ~64'hfff;
          page < cmd.spans[i].addr + cmd.spans[i].length;
          page += 4096
      ) begin
        mem.free_page(page);
      end
    end
  endfunction

  function bit hits_error_page(longint unsigned page);
    return axi != null && axi.hits_error(page, 63);
  endfunction

  function bit sq_full(int unsigned sqid);
    cbg_host_sq sq = sqs[sqid];
    return (sq.tail + 1) % sq.entries == sq.head;
  endfunction

  // Place the SQE and ring the doorbell; waits while the SQ is full
  task submit(cbg_host_cmd cmd);
    cbg_host_sq sq;
    int unsigned epoch = tb_epoch;
    semaphore held;
    if (!sqs.exists(cmd.sqid)) return;
    sq   = sqs[cmd.sqid];
    held = submit_lock[cmd.sqid];
    held.get();
    while (sq_full(
        cmd.sqid
    )) begin
      ring_locked(cmd.sqid);
      @(negedge bar.vif.clk);
      if (epoch != tb_epoch) begin
        held.put();
        return;
      end
    end
    while (outstanding.exists(
        cmd.sqid
    ) && outstanding[cmd.sqid].exists(
        next_cid[cmd.sqid] & 16'hffff
    )) begin
      next_cid[cmd.sqid]++;
    end
    cmd.cid = next_cid[cmd.sqid] & 16'hffff;
    next_cid[cmd.sqid]++;
    if (cmd.moves_data() && cmd.is_sgl() && !cmd.has_sgl_layout()) begin
      build_sgl(cmd, cmd.bytes, cmd.is_write());
    end else if (cmd.moves_data() && !cmd.is_sgl() && cmd.pages.size() == 0) begin
      build_prps(cmd);
    end
    if (cmd.is_write()) write_data(cmd);
    if (cmd.is_read()) begin
      foreach (cmd.pages[i]) mem.fill_page(cmd.pages[i], mix64(cmd.serial));
      foreach (cmd.blocks[i])
      mem.fill_bytes(cmd.blocks[i].addr, cmd.blocks[i].length, mix64(cmd.serial));
      mark_read_targets(cmd, 1);
    end
    write_sqe(sq.base + 64 * sq.tail, cmd.sqe());
    sq.tail = (sq.tail + 1) % sq.entries;
    cmd.submit_cycle = tb_cycle;
    outstanding[cmd.sqid][cmd.cid] = cmd;
    if (sb != null) sb.submitted(cmd);
    if (!rng.chance(doorbell_batch_percent)) ring_locked(cmd.sqid);
    held.put();
  endtask

  function void write_sqe(longint unsigned addr, cbg_pkg::sqe_t entry);
    logic [511:0] raw = entry;
    mem.write_line(addr, raw, '1);
  endfunction

  // Doorbells of one SQ go out under its submit lock, so a later tail never
  // overtakes an earlier one on the bus
  task ring_locked(int unsigned sqid);
    cbg_host_sq  sq = sqs[sqid];
    int unsigned tail = sq.tail;
    if (tail == sq.rung_tail) return;
    sq.rung_tail = tail;
    bar.write(cbg_regs_pkg::BarDoorbell + cbg_regs_pkg::BarDoorbellStride * sqid, tail);
  endtask

  task ring_sq(int unsigned sqid);
    semaphore held;
    if (!sqs.exists(sqid)) return;
    held = submit_lock[sqid];
    held.get();
    if (sqs.exists(sqid)) ring_locked(sqid);
    held.put();
  endtask

  // Batched doorbells are rung at the latest every 256 cycles
  task flush_doorbells();
    int unsigned epoch = tb_epoch;
    forever begin
      repeat (256) @(negedge bar.vif.clk);
      if (epoch != tb_epoch) return;
      ring_all();
    end
  endtask

  task ring_all();
    int unsigned ids[$];
    foreach (sqs[qid]) if (sqs[qid].enabled) ids.push_back(qid);
    foreach (ids[i]) ring_sq(ids[i]);
  endtask

  // Interrupt checker: count CQEs as they become visible
  virtual function void visible(longint unsigned addr, cbg_pkg::line_t data, logic [63:0] strobe);
    if (check_targets) check_target(addr, strobe);
    foreach (cqs[qid]) begin
      cbg_host_cq cq = cqs[qid];
      if (addr + 64 > cq.base && addr < cq.base + 16 * cq.entries) begin
        for (int slot = 0; slot < 4; slot++) begin
          longint unsigned entry_addr = addr + 16 * slot;
          longint unsigned index;
          if (strobe[16*slot+:16] == 0) continue;
          if (entry_addr < cq.base || entry_addr >= cq.base + 16 * cq.entries) begin
            $error("host: CQE write at %h outside CQ %0d", entry_addr, qid);
            continue;
          end
          if (strobe[16*slot+:16] != 16'hffff) $error("host: partial CQE write at %h", entry_addr);
          index = (entry_addr - cq.base) / 16;
          if (axi != null) cq.issued[int'(index)] = axi.visible_issued;
          if (index != cq.written % cq.entries) begin
            $error("host: CQ %0d entry %0d written, expected entry %0d", qid, index,
                   cq.written % cq.entries);
          end
          if (cq.written - cq.consumed >= cq.entries - 1) begin
            $error("host: CQ %0d overflow, %0d entries unconsumed", qid, cq.written - cq.consumed);
            errors++;
          end
          begin
            cbg_pkg::cqe_t entry = data[128*slot+:128];
            bit expected_phase = (cq.written / cq.entries) % 2 == 0;
            if (entry.phase !== expected_phase) begin
              $error("host: CQ %0d entry %0d written with phase %0d, expected %0d", qid, index,
                     entry.phase, expected_phase);
              errors++;
            end
          end
          cq.written++;
          if (cq.irq) begin
            visible_cqes[cq.vector]++;
            last_visible[cq.vector] = tb_cycle;
            cq.unsignalled.push_back(tb_cycle);
            cq.arrivals.push_back(tb_cycle);
            if (cq.starts.size() == 0) cq.starts.push_back(cq.arrivals_base);
          end
        end
      end
    end
  endfunction

  function void check_target(longint unsigned addr, logic [63:0] strobe);
    logic [63:0] allowed = writable.exists(addr >> 6) ? writable[addr>>6] : '0;
    foreach (cqs[qid]) begin
      if ((addr & ~64'd63) + 64 > cqs[qid].base && (addr & ~64'd63) < cqs[qid].base + 16 * cqs[qid].entries)
        return;
    end
    if ((strobe & ~allowed) != 0) begin
      $error("host: write to %h strobe %h outside every open read's data and every CQ (allowed %h)",
             addr & ~64'd63, strobe, allowed);
      stray_writes++;
      errors++;
    end
  endfunction

  // A CQ whose count starts at CQE `start` is due for a request offered at
  // `made` once count + 1 of its CQEs arrived before it, or once the first
  // has waited (time - 1) x 256 cycles. A CQE seen at cycle k reaches the
  // block at edge k + 1. With `surely` set, the time limit must have run out.
  function bit cq_due(cbg_host_cq cq, longint unsigned start, longint unsigned made,
                      bit surely = 0);
    int unsigned arrived = 0;
    longint unsigned limit;
    longint unsigned first;
    for (longint unsigned i = start - cq.arrivals_base; i < cq.arrivals.size(); i++) begin
      if (cq.arrivals[i] < made) arrived++;
    end
    if (arrived == 0) return 0;
    if (arrived >= cq.coalesce_count + 1) return 1;
    if (cq.coalesce_time == 0) return 0;
    first = cq.arrivals[start-cq.arrivals_base];
    limit = 64'(cq.coalesce_time - (surely ? 0 : 1)) * 256;
    return made - first + (surely ? 0 : 2) >= limit;
  endfunction

  // A request may cover several CQEs, but never one that is not yet visible,
  // and it must be due on one of its vector's CQs
  virtual function void interrupt(int unsigned vector, longint unsigned made);
    bit known = 0;
    bit due = 0;
    int unsigned arrived = 0;
    int unsigned fewest = 'hffff;
    foreach (cqs[qid]) begin
      cbg_host_cq cq = cqs[qid];
      if (!cq.irq || cq.vector != vector) continue;
      known = 1;
      foreach (cq.starts[i]) if (cq_due(cq, cq.starts[i], made)) due = 1;
      foreach (cq.unsignalled[i]) if (cq.unsignalled[i] < made) arrived++;
      if (cq.coalesce_count < fewest) fewest = cq.coalesce_count;
    end
    if (!known) begin
      $error("host: MSI-X vector %0d has no interrupt-enabled CQ", vector);
      errors++;
    end

    // Counted over the whole vector too, in case the count is kept per vector
    if (known && !due && arrived < fewest + 1) begin
      string waiting = "";
      foreach (cqs[qid]) begin
        if (cqs[qid].irq && cqs[qid].vector == vector && cqs[qid].unsignalled.size() > 0) begin
          waiting = {
            waiting,
            $sformatf(
                " CQ %0d has %0d, the oldest seen at cycle %0d;",
                qid,
                cqs[qid].unsignalled.size(),
                cqs[qid].unsignalled[0]
            )
          };
        end
      end
      early_interrupts++;
      if (strict_early) begin
        $error(
            "host: MSI-X on vector %0d offered at cycle %0d before any CQ reached its count or time:%s",
            vector, made, waiting);
        errors++;
      end else begin
        $warning(
            "host: MSI-X on vector %0d offered at cycle %0d before any CQ reached its count or time:%s",
            vector, made, waiting);
      end
    end
    interrupts[vector]++;
    last_interrupt[vector] = tb_cycle;
    if (!visible_cqes.exists(vector) || interrupts[vector] > visible_cqes[vector]) begin
      $error("host: MSI-X %0d on vector %0d with only %0d CQEs visible", interrupts[vector],
             vector, visible_cqes.exists(vector) ? visible_cqes[vector] : 0);
      errors++;
    end

    // The request covers every CQE of the vector that arrived before it was
    // taken. In the CQ's own count, a CQ that was surely due restarts after
    // the CQEs that arrived before the request was offered, one that may have
    // been due may restart or not, and any other CQ goes on counting.
    foreach (cqs[qid]) begin
      cbg_host_cq cq = cqs[qid];
      longint unsigned next = cq.arrivals_base;
      longint unsigned kept[$];
      if (!cq.irq || cq.vector != vector) continue;
      while (cq.unsignalled.size() > 0 && cq.unsignalled[0] < tb_cycle)
      void'(cq.unsignalled.pop_front());
      if (cq.starts.size() == 0) continue;
      foreach (cq.arrivals[i]) if (cq.arrivals[i] + 1 < made) next = cq.arrivals_base + i + 1;
      foreach (cq.starts[i]) begin
        if (cq_due(cq, cq.starts[i], made, 1)) kept.push_back(next);
        else if (cq_due(cq, cq.starts[i], made)) begin
          kept.push_back(cq.starts[i]);
          kept.push_back(next);
        end else kept.push_back(cq.starts[i]);
      end
      kept.sort();
      cq.starts = kept.unique();
      while (cq.arrivals_base < cq.starts[0]) begin
        void'(cq.arrivals.pop_front());
        cq.arrivals_base++;
      end
    end
  endfunction

  // Latest cycle for the request of the CQ's oldest unsignalled CQE
  function longint unsigned irq_deadline(cbg_host_cq cq);
    longint unsigned deadline = '1;
    if (cq.unsignalled.size() > cq.coalesce_count) begin
      deadline = cq.unsignalled[cq.coalesce_count] + irq_slack;
    end
    if (cq.coalesce_time != 0 && cq.unsignalled.size() > 0) begin
      longint unsigned timed = cq.unsignalled[0] + 64'(cq.coalesce_time) * 256 + irq_slack;
      if (timed < deadline) deadline = timed;
    end
    return deadline;
  endfunction

  // Run every cycle: a CQE left unsignalled past its deadline is an error,
  // unless a request of its vector was already offered in time. While the
  // port holds a request for want of ready, other vectors cannot be offered,
  // so their deadlines stretch to the slack after the port frees up.
  function void check_interrupt_deadlines();
    if (axi != null && axi.msix_waiting) msix_port_busy = tb_cycle;
    foreach (cqs[qid]) begin
      cbg_host_cq cq = cqs[qid];
      longint unsigned deadline;
      if (!cq.irq || cq.unsignalled.size() == 0) continue;
      deadline = irq_deadline(cq);
      if (msix_port_busy + irq_slack > deadline) deadline = msix_port_busy + irq_slack;
      if (tb_cycle <= deadline) continue;
      if (axi != null && axi.msix_waiting && axi.vif.msix_vector == cq.vector &&
          axi.msix_made <= deadline) begin
        continue;
      end
      $error(
          "host: CQ %0d has %0d CQEs unsignalled since cycle %0d, due by cycle %0d (count %0d, time %0d)",
          qid, cq.unsignalled.size(), cq.unsignalled[0], deadline, cq.coalesce_count,
          cq.coalesce_time);
      late_interrupts++;
      errors++;
      cq.unsignalled.delete();
    end
  endfunction

  // At a quiescent point every CQE is signalled, except fewer than count + 1
  // on a CQ without a time limit
  function void check_interrupts_settled();
    foreach (cqs[qid]) begin
      cbg_host_cq cq = cqs[qid];
      if (!cq.irq || cq.unsignalled.size() == 0) continue;
      if (cq.coalesce_time == 0 && cq.unsignalled.size() <= cq.coalesce_count) continue;
      $error("host: CQ %0d CQE visible at cycle %0d on vector %0d was never signalled", qid,
             cq.unsignalled[0], cq.vector);
      errors++;
    end
  endfunction

  // CQE consumer: phase check, SQ head tracking and head doorbells
  task poll_cqs();
    int unsigned epoch = tb_epoch;
    int unsigned ids[$];
    fork
      forever begin
        @(negedge bar.vif.clk);
        if (epoch != tb_epoch) break;
        #2;
        check_interrupt_deadlines();
      end
    join_none
    forever begin
      @(negedge bar.vif.clk);
      if (epoch != tb_epoch) return;
      if (cq_poll_gap != 0) begin
        repeat (cq_poll_gap) @(negedge bar.vif.clk);
        if (epoch != tb_epoch) return;
      end
      ids.delete();
      foreach (cqs[qid]) ids.push_back(qid);
      foreach (ids[i]) begin
        int unsigned qid = ids[i];
        cbg_host_cq  cq;
        int unsigned taken = 0;
        if (!cqs.exists(qid)) continue;
        cq = cqs[qid];
        if (!cq.enabled) continue;
        forever begin
          cbg_pkg::cqe_t entry = {
            mem.read_qword(cq.base + 16 * cq.head + 8), mem.read_qword(cq.base + 16 * cq.head)
          };
          if (entry.phase != cq.phase) break;
          consume(cq, entry);
          cq.head = (cq.head + 1) % cq.entries;
          if (cq.head == 0) begin
            cq.phase = !cq.phase;
            cq_wraps++;
          end
          cq.consumed++;
          taken++;
        end
        if (taken > 0) begin
          int unsigned head = cq.head;
          repeat (cq_doorbell_delay) @(negedge bar.vif.clk);
          if (epoch != tb_epoch) return;
          bar.write(cbg_regs_pkg::BarDoorbell + cbg_regs_pkg::BarDoorbellStride * qid + 4, head);
        end
      end
    end
  endtask

  function void consume(cbg_host_cq cq, cbg_pkg::cqe_t entry);
    cbg_host_cmd cmd;
    if (!sqs.exists(entry.sqid) || sqs[entry.sqid].cqid != cq.qid || !sqs[entry.sqid].enabled) begin
      $error("host: CQ %0d got a CQE for SQ %0d", cq.qid, entry.sqid);
      errors++;
      return;
    end
    if (!outstanding.exists(entry.sqid) || !outstanding[entry.sqid].exists(entry.cid)) begin
      $error("host: CQE for SQ %0d CID %0d, no such command outstanding", entry.sqid, entry.cid);
      errors++;
      return;
    end
    if (entry.sqhd >= sqs[entry.sqid].entries)
      $error("host: SQ head %0d past the queue", entry.sqhd);
    sqs[entry.sqid].head = entry.sqhd;
    cmd = outstanding[entry.sqid][entry.cid];
    outstanding[entry.sqid].delete(entry.cid);
    cmd.done = 1;
    cmd.complete_cycle = tb_cycle;
    cmd.status = {entry.sct, entry.sc};
    cmd.dw0 = entry.dw0;
    if (cq.issued.exists(cq.head)) cmd.cqe_issued = cq.issued[cq.head];
    if (cmd.guards.size() > 0) check_guards(cmd);
    if (sb != null) sb.completed(cmd);
    if (cmd.moves_data() && cmd.status == 0) begin
      completed_cmds[cmd.nsid]++;
      completed_bytes[cmd.nsid] += cmd.bytes;
    end
    if (cmd.moves_data() || cmd.spans.size() > 0) release_pages(cmd);
  endfunction

  // Commands of a deleted SQ that were never fetched; any CQE for them later
  // is an error
  function void abandon(int unsigned sqid);
    cbg_host_cmd cmds[int unsigned];
    if (!outstanding.exists(sqid)) return;
    cmds = outstanding[sqid];
    foreach (cmds[cid]) begin
      if (sb != null) sb.abandoned(cmds[cid]);
      if (cmds[cid].moves_data()) release_pages(cmds[cid]);
    end
    outstanding.delete(sqid);
    sqs[sqid].enabled = 0;
  endfunction

  function int unsigned pending(int unsigned sqid = 'hffff);
    int unsigned count = 0;
    foreach (outstanding[qid]) if (sqid == 'hffff || sqid == qid) count += outstanding[qid].size();
    return count;
  endfunction
endclass
