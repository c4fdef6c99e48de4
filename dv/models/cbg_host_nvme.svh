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

  // Command data into the host pages, split where a window crosses a page.
  // In the 512-byte format content[i] is the whole new content of the i-th
  // chunk touched, and only the command's own sectors are sent.
  function void write_data(cbg_host_cmd cmd);
    int unsigned lines_per_lba = cmd.lba_bytes / 64;
    for (int lba = 0; lba <= cmd.nlb; lba++) begin
      longint unsigned absolute = cmd.slba + lba;
      int unsigned chunk = cmd.lba_bytes == 4096 ? lba : int'(absolute / 8 - cmd.slba / 8);
      int unsigned first_line = cmd.lba_bytes == 4096 ? 0 : int'(absolute % 8) * 8;
      for (int line = 0; line < lines_per_lba; line++) begin
        longint unsigned position = 64'(lba) * cmd.lba_bytes + 64 * line;
        cbg_pkg::line_t data = content_line(cmd.content[chunk], first_line + line);
        int unsigned room = cmd.page_room(position);
        if (room >= 64) begin
          mem.write_window(cmd.host_addr(position), data, 64);
        end else begin
          mem.write_window(cmd.host_addr(position), data, room);
          mem.write_window(cmd.host_addr(position + room), data >> (8 * room), 64 - room);
          split_windows++;
        end
      end
    end
  endfunction

  function cbg_pkg::line_t read_chunk_line(cbg_host_cmd cmd, int unsigned chunk, int unsigned line);
    longint unsigned position = 64'(chunk) * 4096 + 64 * line;
    int unsigned room = cmd.page_room(position);
    cbg_pkg::line_t data;
    if (room >= 64) return mem.read_window(cmd.host_addr(position), 64);
    data = mem.read_window(cmd.host_addr(position), room);
    data |= mem.read_window(cmd.host_addr(position + room), 64 - room) << (8 * room);
    return data;
  endfunction

  function void release_pages(cbg_host_cmd cmd);
    foreach (cmd.pages[i]) mem.free_page(cmd.pages[i]);
    foreach (cmd.list_pages[i]) mem.free_page(cmd.list_pages[i]);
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
    if (cmd.moves_data() && cmd.pages.size() == 0) build_prps(cmd);
    if (cmd.is_write()) write_data(cmd);
    if (cmd.is_read()) foreach (cmd.pages[i]) mem.fill_page(cmd.pages[i], mix64(cmd.serial));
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
          if (index != cq.written % cq.entries) begin
            $error("host: CQ %0d entry %0d written, expected entry %0d", qid, index,
                   cq.written % cq.entries);
          end
          if (cq.written - cq.consumed >= cq.entries - 1) begin
            $error("host: CQ %0d overflow, %0d entries unconsumed", qid, cq.written - cq.consumed);
          end
          cq.written++;
          if (cq.irq) begin
            visible_cqes[cq.vector]++;
            last_visible[cq.vector] = tb_cycle;
          end
        end
      end
    end
  endfunction

  // A request may cover several CQEs, but never one that is not yet visible
  virtual function void interrupt(int unsigned vector);
    bit known = 0;
    foreach (cqs[qid]) if (cqs[qid].irq && cqs[qid].vector == vector) known = 1;
    if (!known) $error("host: MSI-X vector %0d has no interrupt-enabled CQ", vector);
    interrupts[vector]++;
    last_interrupt[vector] = tb_cycle;
    if (!visible_cqes.exists(vector) || interrupts[vector] > visible_cqes[vector]) begin
      $error("host: MSI-X %0d on vector %0d with only %0d CQEs visible", interrupts[vector],
             vector, visible_cqes.exists(vector) ? visible_cqes[vector] : 0);
    end
  endfunction

  function void check_interrupts_settled();
    foreach (last_visible[vector]) begin
      if (!last_interrupt.exists(vector) || last_interrupt[vector] < last_visible[vector]) begin
        $error("host: CQE visible at cycle %0d on vector %0d was never signalled",
               last_visible[vector], vector);
      end
    end
  endfunction

  // CQE consumer: phase check, SQ head tracking and head doorbells
  task poll_cqs();
    int unsigned epoch = tb_epoch;
    int unsigned ids[$];
    forever begin
      @(negedge bar.vif.clk);
      if (epoch != tb_epoch) return;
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
    if (sb != null) sb.completed(cmd);
    if (cmd.moves_data() && cmd.status == 0) begin
      completed_cmds[cmd.nsid]++;
      completed_bytes[cmd.nsid] += cmd.bytes;
    end
    if (cmd.moves_data()) release_pages(cmd);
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
