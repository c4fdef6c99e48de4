// Unit testbench of cbg_prp_dma with cbg_chunk_buf
module tb_prp_dma;
  import cbg_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgLayout;
  localparam int unsigned Ns = Cfg.NumNs;
  localparam int unsigned Tags = Cfg.NumTags;
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  glb_cfg_t glb_cfg;
  ns_cfg_t ns_cfg[Ns];

  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic [Ns-1:0] cmd_ns_ready;
  logic cmd_split_valid;
  logic cmd_split_ready;
  cmd_split_t cmd_split;
  logic [Ns-1:0] tag_ns_ok;
  logic tag_alloc_valid;
  ns_t tag_alloc_ns;
  logic tag_alloc_ready;
  tag_t tag_alloc_tag;
  logic [Ns-1:0] buf_ns_ok;
  logic buf_alloc_valid;
  ns_t buf_alloc_ns;
  logic buf_alloc_ready;
  buf_id_t buf_alloc_id;
  logic task_new_valid;
  logic task_new_ready;
  task_new_t task_new;
  logic dma_req_valid;
  logic dma_req_ready;
  dma_req_t dma_req;
  logic dma_rsp_valid;
  logic dma_rsp_ready;
  dma_rsp_t dma_rsp;
  logic host_ar_valid;
  logic host_ar_ready;
  haxi_ar_t host_ar;
  logic host_r_valid;
  logic host_r_ready;
  haxi_r_t host_r;
  logic host_aw_valid;
  logic host_aw_ready;
  haxi_aw_t host_aw;
  logic host_w_valid;
  logic host_w_ready;
  haxi_w_t host_w;
  logic host_b_valid;
  logic host_b_ready;
  haxi_b_t host_b;
  logic admin_dma_valid;
  logic admin_dma_ready;
  admin_dma_req_t admin_dma_req;
  logic admin_dma_rsp_valid;
  admin_dma_rsp_t admin_dma_rsp;
  logic dma_idle;
  logic buf_ref_valid;
  buf_ref_t buf_ref;
  logic [Cfg.NumBufs-1:0] buf_nonzero;
  logic wr_valid[CbNumWr];
  logic wr_ready[CbNumWr];
  cb_wr_req_t wr[CbNumWr];
  logic rd_valid[CbNumRd];
  logic rd_ready[CbNumRd];
  cb_rd_req_t rd[CbNumRd];
  logic rd_rsp_valid[CbNumRd];
  cb_rd_rsp_t rd_rsp[CbNumRd];

  // Buffer ports of the other units, driven by the testbench. The CSR and the
  // side-traffic processes drive different elements.
  /* verilator lint_off MULTIDRIVEN */
  logic tb_wr_valid[CbNumWr];
  cb_wr_req_t tb_wr[CbNumWr];
  logic tb_rd_valid[CbNumRd];
  cb_rd_req_t tb_rd[CbNumRd];
  /* verilator lint_on MULTIDRIVEN */

  for (genvar port = 0; port < int'(CbNumWr); port++) begin : g_tb_wr
    if (port != int'(CbWrHost)) begin : g_drive
      assign wr_valid[port] = tb_wr_valid[port];
      assign wr[port] = tb_wr[port];
    end
  end

  for (genvar port = 0; port < int'(CbNumRd); port++) begin : g_tb_rd
    if (port != int'(CbRdHost)) begin : g_drive
      assign rd_valid[port] = tb_rd_valid[port];
      assign rd[port] = tb_rd[port];
    end
  end

  cbg_prp_dma #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .glb_cfg            (glb_cfg),
      .ns_cfg             (ns_cfg),
      .cmd_valid          (cmd_valid),
      .cmd_ready          (cmd_ready),
      .cmd                (cmd),
      .cmd_ns_ready       (cmd_ns_ready),
      .cmd_split_valid    (cmd_split_valid),
      .cmd_split_ready    (cmd_split_ready),
      .cmd_split          (cmd_split),
      .tag_ns_ok          (tag_ns_ok),
      .tag_alloc_valid    (tag_alloc_valid),
      .tag_alloc_ns       (tag_alloc_ns),
      .tag_alloc_ready    (tag_alloc_ready),
      .tag_alloc_tag      (tag_alloc_tag),
      .buf_ns_ok          (buf_ns_ok),
      .buf_alloc_valid    (buf_alloc_valid),
      .buf_alloc_ns       (buf_alloc_ns),
      .buf_alloc_ready    (buf_alloc_ready),
      .buf_alloc_id       (buf_alloc_id),
      .task_new_valid     (task_new_valid),
      .task_new_ready     (task_new_ready),
      .task_new           (task_new),
      .dma_req_valid      (dma_req_valid),
      .dma_req_ready      (dma_req_ready),
      .dma_req            (dma_req),
      .dma_rsp_valid      (dma_rsp_valid),
      .dma_rsp_ready      (dma_rsp_ready),
      .dma_rsp            (dma_rsp),
      .host_ar_valid      (host_ar_valid),
      .host_ar_ready      (host_ar_ready),
      .host_ar            (host_ar),
      .host_r_valid       (host_r_valid),
      .host_r_ready       (host_r_ready),
      .host_r             (host_r),
      .host_aw_valid      (host_aw_valid),
      .host_aw_ready      (host_aw_ready),
      .host_aw            (host_aw),
      .host_w_valid       (host_w_valid),
      .host_w_ready       (host_w_ready),
      .host_w             (host_w),
      .host_b_valid       (host_b_valid),
      .host_b_ready       (host_b_ready),
      .host_b             (host_b),
      .cb_wr_valid        (wr_valid[CbWrHost]),
      .cb_wr_ready        (wr_ready[CbWrHost]),
      .cb_wr              (wr[CbWrHost]),
      .cb_rd_valid        (rd_valid[CbRdHost]),
      .cb_rd_ready        (rd_ready[CbRdHost]),
      .cb_rd              (rd[CbRdHost]),
      .cb_rd_rsp_valid    (rd_rsp_valid[CbRdHost]),
      .cb_rd_rsp          (rd_rsp[CbRdHost]),
      .admin_dma_valid    (admin_dma_valid),
      .admin_dma_ready    (admin_dma_ready),
      .admin_dma_req      (admin_dma_req),
      .admin_dma_rsp_valid(admin_dma_rsp_valid),
      .admin_dma_rsp      (admin_dma_rsp),
      .dma_idle           (dma_idle)
  );

  cbg_chunk_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .glb_cfg        (glb_cfg),
      .ns_cfg         (ns_cfg),
      .buf_ns_ok      (buf_ns_ok),
      .buf_alloc_valid(buf_alloc_valid),
      .buf_alloc_ns   (buf_alloc_ns),
      .buf_alloc_ready(buf_alloc_ready),
      .buf_alloc_id   (buf_alloc_id),
      .buf_ref_valid  (buf_ref_valid),
      .buf_ref        (buf_ref),
      .buf_nonzero    (buf_nonzero),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr             (wr),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd             (rd),
      .rd_rsp_valid   (rd_rsp_valid),
      .rd_rsp         (rd_rsp)
  );

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  string test_name;
  int unsigned seed;
  int errors = 0;
  int host_min_latency = 4;
  int host_max_latency = 60;
  int backpressure = 1;
  int task_ready_pct = 80;
  int range_extra_latency = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Host memory: unwritten bytes read as a pattern of their address
  // ---------------------------------------------------------------------------
  byte unsigned mem[longint unsigned];
  bit bad_read_page[longint unsigned];
  bit bad_write_page[longint unsigned];

  function automatic byte unsigned mem_rd(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return byte'(addr ^ (addr >> 8) ^ (addr >> 17) ^ 8'h5a);
  endfunction

  function automatic void mem_wr64(longint unsigned addr, longint unsigned value);
    for (int i = 0; i < 8; i++) mem[addr+i] = byte'(value >> (8 * i));
  endfunction

  longint unsigned next_page = 64'h0000_0010_0000_0000;
  function automatic longint unsigned new_page();
    next_page += 64'h1000 * urand(1, 3);
    return next_page;
  endfunction

  // ---------------------------------------------------------------------------
  // Host AXI slave: random latency, out of order across IDs, in order per ID
  // ---------------------------------------------------------------------------
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int sent;
    longint ready_at;
    bit error;
  } rd_burst_t;

  rd_burst_t rd_q[$];
  rd_burst_t r_cur;
  bit r_busy = 0;
  longint r_beats = 0;

  // Only the oldest burst of each ID can send, so beats of one ID stay in order
  function automatic int pick_burst();
    int candidates[$];
    bit seen[int];
    for (int i = 0; i < rd_q.size(); i++) begin
      if (!seen.exists(rd_q[i].id)) begin
        seen[rd_q[i].id] = 1;
        if (rd_q[i].ready_at <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[backpressure?$urandom%candidates.size() : 0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      host_ar_ready <= 1'b0;
      host_r_valid  <= 1'b0;
    end else begin
      bit free;
      if (host_ar_valid && host_ar_ready) begin
        rd_burst_t burst;
        burst.id = host_ar.id;
        burst.addr = host_ar.addr;
        burst.beats = host_ar.len + 1;
        burst.sent = 0;
        burst.ready_at = cycle + urand(host_min_latency, host_max_latency);
        if (host_ar.id >= 126) burst.ready_at += range_extra_latency;
        burst.error = bad_read_page.exists(host_ar.addr >> 12);
        if (((host_ar.addr & 64'hfff) + 64 * host_ar.len) >= 4096 + (host_ar.addr & 63)) begin
          $error("read burst crosses a page: %h len %0d", host_ar.addr, host_ar.len);
          errors++;
        end
        rd_q.push_back(burst);
      end
      host_ar_ready <= backpressure ? ($urandom % 4 != 0) : 1'b1;

      free = !host_r_valid;
      if (host_r_valid && host_r_ready) begin
        r_beats++;
        free = 1;
        host_r_valid <= 1'b0;
      end
      if (free && (!backpressure || $urandom % 5 != 0)) begin
        int pick;
        pick = pick_burst();
        if (pick >= 0) begin
          longint unsigned base;
          rd_burst_t burst;
          burst = rd_q[pick];
          base  = (burst.addr & ~64'h3f) + 64 * burst.sent;
          for (int b = 0; b < 64; b++) host_r.data[8*b+:8] <= mem_rd(base + b);
          host_r.id <= haxi_id_t'(burst.id);
          host_r.resp <= burst.error ? 2'b10 : 2'b00;
          host_r.last <= burst.sent + 1 == burst.beats;
          host_r_valid <= 1'b1;
          burst.sent++;
          if (burst.sent == burst.beats) rd_q.delete(pick);
          else rd_q[pick] = burst;
        end
      end
    end
  end

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    bit error;
  } wr_burst_t;

  typedef struct {
    int id;
    bit error;
    longint ready_at;
  } b_entry_t;

  wr_burst_t aw_q[$];
  b_entry_t b_q[$];
  haxi_w_t w_q[$];
  int w_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_aw_ready <= 1'b0;
      host_w_ready  <= 1'b0;
      host_b_valid  <= 1'b0;
    end else begin
      if (host_aw_valid && host_aw_ready) begin
        wr_burst_t burst;
        burst.id = host_aw.id;
        burst.addr = host_aw.addr;
        burst.beats = host_aw.len + 1;
        burst.error = bad_write_page.exists(host_aw.addr >> 12);
        aw_q.push_back(burst);
      end
      // W may run ahead of its AW, so beats wait here for their burst
      if (host_w_valid && host_w_ready) w_q.push_back(host_w);
      while (w_q.size() != 0 && aw_q.size() != 0) begin
        longint unsigned base;
        haxi_w_t beat;
        beat = w_q.pop_front();
        base = (aw_q[0].addr & ~64'h3f) + 64 * w_count;
        for (int b = 0; b < 64; b++) begin
          if (beat.strb[b]) begin
            if (base + b < aw_q[0].addr || ((base + b) >> 12) != (aw_q[0].addr >> 12)) begin
              $error("strobe outside the burst at %h", base + b);
              errors++;
            end
            if (!aw_q[0].error) mem[base+b] = beat.data[8*b+:8];
          end
        end
        w_count++;
        if (beat.last != (w_count == aw_q[0].beats)) begin
          $error("W last out of place");
          errors++;
        end
        if (w_count == aw_q[0].beats) begin
          b_entry_t entry;
          entry.id = aw_q[0].id;
          entry.error = aw_q[0].error;
          entry.ready_at = cycle + urand(host_min_latency, host_max_latency);
          b_q.push_back(entry);
          void'(aw_q.pop_front());
          w_count = 0;
        end
      end
      host_aw_ready <= backpressure ? ($urandom % 3 != 0) : 1'b1;
      host_w_ready  <= backpressure ? ($urandom % 4 != 0) : 1'b1;
      if (host_b_valid && host_b_ready) host_b_valid <= 1'b0;
      if ((!host_b_valid || host_b_ready) && b_q.size() != 0 && b_q[0].ready_at <= cycle) begin
        host_b.id <= haxi_id_t'(b_q[0].id);
        host_b.resp <= b_q[0].error ? 2'b10 : 2'b00;
        host_b_valid <= 1'b1;
        void'(b_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of a command
  // ---------------------------------------------------------------------------
  typedef struct {
    cmd_t c;
    longint unsigned pages[$];
    int bad_entry;
    bit bad_list;
    bit expect_split_error;
    status_t split_status;
    int task_count;
    bit done;
  } cmd_rec_t;

  typedef struct {
    chunk_t chunk;
    sector_mask_t sectors;
    task_kind_e kind;
    int xfer_offset;
    int length;
  } exp_task_t;

  cmd_rec_t cmds[int];
  exp_task_t expected[int][$];
  int lba_bytes[int];

  // Tasks of one LBA range, in chunk order
  function automatic void split_range(int slot, longint unsigned slba, longint unsigned count,
                                      bit fmt4k, task_kind_e kind, ref int xfer);
    longint unsigned lba = slba;
    longint unsigned left = count;
    while (left != 0) begin
      exp_task_t t;
      int n;
      if (fmt4k) begin
        n = 1;
        t.chunk = chunk_t'(lba);
        t.sectors = 8'hff;
      end else begin
        n = 8 - int'(lba % 8);
        if (n > left) n = int'(left);
        t.chunk   = chunk_t'(lba / 8);
        t.sectors = sector_mask_t'(((1 << n) - 1) << (lba % 8));
      end
      t.kind = kind;
      t.xfer_offset = xfer;
      t.length = fmt4k ? 4096 : n * 512;
      expected[slot].push_back(t);
      xfer += t.length;
      lba += n;
      left -= n;
    end
  endfunction

  // Build data pages and the PRP list for a transfer
  function automatic void build_prps(int slot, longint unsigned total, int offset1, int list_offset,
                                     int chain_every);
    int npages;
    longint unsigned list_page;
    int slot_in_page;
    int capacity;
    int written;
    npages = int'((offset1 + total + 4095) / 4096);
    cmds[slot].pages.delete();
    for (int p = 0; p < npages; p++) cmds[slot].pages.push_back(new_page());
    cmds[slot].c.prp1 = cmds[slot].pages[0] + offset1;
    cmds[slot].c.prp2 = 64'hdead_0000_0000_0000;
    if (npages == 2) cmds[slot].c.prp2 = cmds[slot].pages[1];
    if (npages > 2) begin
      // A list page chains only at its last entry, so short pages are made
      // by placing each list near the end of its page
      if (chain_every != 0) list_offset = 4096 - 8 * chain_every;
      list_page = new_page();
      cmds[slot].c.prp2 = list_page + list_offset;
      capacity = (4096 - list_offset) / 8;
      slot_in_page = 0;
      written = 0;
      while (written < npages - 1) begin
        if (slot_in_page == capacity - 1 && (npages - 1 - written) > 1) begin
          longint unsigned next;
          next = new_page();
          mem_wr64(list_page + list_offset + 8 * slot_in_page,
                   next + ((chain_every != 0) ? 4096 - 8 * chain_every : 0));
          list_page = next;
          list_offset = (chain_every != 0) ? 4096 - 8 * chain_every : 0;
          slot_in_page = 0;
          capacity = (4096 - list_offset) / 8;
        end else begin
          mem_wr64(list_page + list_offset + 8 * slot_in_page, cmds[slot].pages[written+1]);
          slot_in_page++;
          written++;
        end
      end
    end
  endfunction

  function automatic longint unsigned host_addr(int slot, int x);
    longint unsigned position;
    position = (cmds[slot].c.prp1 & 64'hfff) + x;
    return cmds[slot].pages[position/4096] + position % 4096;
  endfunction

  // Expected DMA status of a task from the PRP faults planted in its command
  function automatic status_t task_status(int slot, exp_task_t t);
    longint unsigned first;
    longint unsigned last;
    int npages;
    npages = cmds[slot].pages.size();
    first  = ((cmds[slot].c.prp1 & 64'hfff) + t.xfer_offset) / 4096;
    last   = ((cmds[slot].c.prp1 & 64'hfff) + t.xfer_offset + t.length - 1) / 4096;
    for (longint unsigned p = first; p <= last; p++) begin
      if (p != 0 && npages > 2 && cmds[slot].bad_list) return StsDataTransferError;
      if (bad_read_page.exists(cmds[slot].pages[p] >> 12) && cmds[slot].c.kind == KindWrite)
        return StsDataTransferError;
      if (bad_write_page.exists(cmds[slot].pages[p] >> 12) && cmds[slot].c.kind == KindRead)
        return StsDataTransferError;
    end
    for (longint unsigned p = first; p <= last; p++) begin
      if (p != 0 && npages > 2 && cmds[slot].bad_entry == int'(p) - 1) return StsInvalidPrpOffset;
    end
    return StsSuccess;
  endfunction

  // ---------------------------------------------------------------------------
  // Command source
  // ---------------------------------------------------------------------------
  cmd_t cmd_q[$];
  int next_slot = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
      end
      if ((!cmd_valid || cmd_ready) && cmd_q.size() != 0) begin
        int pick;
        pick = -1;
        // cmd_ns_ready still shows room taken by a command accepted at this edge
        for (int i = 0; i < cmd_q.size(); i++) begin
          if (pick < 0 && cmd_ns_ready[cmd_q[i].ns] &&
              !(cmd_valid && cmd_ready && cmd.ns == cmd_q[i].ns))
            pick = i;
        end
        if (pick >= 0 && !(cmd_valid && !cmd_ready)) begin
          cmd <= cmd_q[pick];
          cmd_valid <= 1'b1;
          cmd_q.delete(pick);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // In-flight side: tags, task sink, DMA requests, checks
  // ---------------------------------------------------------------------------
  bit tag_busy[Tags];
  bit buf_owned[Cfg.NumBufs];
  bit ns_blocked[Ns];
  int free_tags;
  task_new_t tasks_seen[$];
  int task_index[int];
  int dma_outstanding = 0;
  int tasks_total = 0;
  int splits_total = 0;
  int dma_done_total = 0;
  bit do_dma = 1;
  bit check_data = 1;

  typedef struct {
    task_new_t t;
    int slot;
    exp_task_t e;
    dma_op_e op;
  } pending_t;

  pending_t by_tag[int];
  task_new_t dma_wait_q[$];
  int line_fill[int][int];

  always_comb begin
    int count;
    int lowest;
    count  = 0;
    lowest = 0;
    for (int t = Tags - 1; t >= 0; t--) begin
      if (!tag_busy[t]) begin
        count++;
        lowest = t;
      end
    end
    free_tags = count;
    tag_alloc_tag = tag_t'(lowest);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_ns_ok <= '0;
    end else begin
      for (int ns = 0; ns < int'(Ns); ns++) begin
        tag_ns_ok[ns] <= !ns_blocked[ns] &&
            (free_tags - int'(tag_alloc_valid && tag_alloc_ready) - int'(ns_blocked[ns])) > 1;
      end
    end
  end

  assign tag_alloc_ready = tag_ns_ok[tag_alloc_ns];

  always @(posedge clk) begin
    if (rst_n && tag_alloc_valid && tag_alloc_ready) begin
      if (tag_busy[tag_alloc_tag]) begin
        $error("tag %0d granted twice", tag_alloc_tag);
        errors++;
      end
      tag_busy[tag_alloc_tag] <= 1'b1;
    end
  end

  // Task sink and comparison with the model
  always @(posedge clk) begin
    if (!rst_n) begin
      task_new_ready <= 1'b0;
    end else begin
      task_new_ready <= backpressure ? (urand(1, 100) <= task_ready_pct) : 1'b1;
      if (task_new_valid && task_new_ready) begin
        int slot;
        exp_task_t e;
        slot = task_new.slot;
        tasks_total++;
        if (!expected.exists(slot) || expected[slot].size() == 0) begin
          $error("unexpected task for slot %0d", slot);
          errors++;
        end else begin
          e = expected[slot].pop_front();
          if (task_new.chunk != e.chunk || task_new.sectors != e.sectors || task_new.kind != e.kind ||
              task_new.ns != cmds[slot].c.ns) begin
            $error(
                "slot %0d task chunk %0d sectors %b kind %0d, expected chunk %0d sectors %b kind %0d",
                slot, task_new.chunk, task_new.sectors, task_new.kind, e.chunk, e.sectors, e.kind);
            errors++;
          end
          // A partial chunk of Write Zeroes carries a buffer for its merge
          if (task_new.has_buf != (e.kind == KindWrite || e.kind == KindRead ||
                                   (e.kind == KindZeroes && e.sectors != '1))) begin
            $error("slot %0d has_buf wrong", slot);
            errors++;
          end
          cmds[slot].task_count++;
          if (task_new.has_buf) begin
            if (buf_owned[task_new.buf_id]) begin
              $error("buffer %0d allocated while still held", task_new.buf_id);
              errors++;
            end
            if (32'(task_new.buf_id) >= Cfg.NumBufs - 1) begin
              $error("buffer %0d outside the pool allocated", task_new.buf_id);
              errors++;
            end
            if (buf_nonzero[task_new.buf_id]) begin
              $error("buffer %0d nonzero flag not cleared at allocation", task_new.buf_id);
              errors++;
            end
            buf_owned[task_new.buf_id] = 1;
          end
          // Only reads and writes move host data; the buffer of a partial
          // Write Zeroes chunk is filled by the back end's zero fill
          if (task_new.has_buf && do_dma && (e.kind == KindWrite || e.kind == KindRead)) begin
            pending_t p;
            p.t = task_new;
            p.slot = slot;
            p.e = e;
            by_tag[task_new.tag] = p;
            dma_wait_q.push_back(task_new);
          end else begin
            release_task(task_new);
          end
        end
      end
    end
  end

  // Task end: a third of the buffers get an extra reader first (hold, then
  // one release per reader), and the buffer stays owned until the last release
  typedef struct {
    task_new_t t;
    buf_ref_op_e op;
    bit last;
  } ref_step_t;

  ref_step_t release_q[$];

  task automatic release_task(task_new_t t);
    if (t.has_buf && $urandom % 3 == 0) begin
      release_q.push_back('{t, BufHold, 0});
      release_q.push_back('{t, BufRelease, 0});
    end
    release_q.push_back('{t, BufRelease, 1});
  endtask

  always @(posedge clk) begin
    buf_ref_valid <= 1'b0;
    if (rst_n && release_q.size() != 0 && ($urandom % 2 == 0 || !backpressure)) begin
      ref_step_t step;
      step = release_q.pop_front();
      if (step.t.has_buf) begin
        buf_ref_valid <= 1'b1;
        buf_ref.buf_id <= step.t.buf_id;
        buf_ref.op <= step.op;
        if (step.last) buf_owned[step.t.buf_id] = 0;
      end
      if (step.last) tag_busy[step.t.tag] <= 1'b0;
    end
  end

  // Split results
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_split_ready <= 1'b0;
    end else begin
      cmd_split_ready <= backpressure ? ($urandom % 3 != 0) : 1'b1;
      if (cmd_split_valid && cmd_split_ready) begin
        int slot;
        slot = cmd_split.slot;
        splits_total++;
        if (!cmds.exists(slot)) begin
          $error("split for unknown slot %0d", slot);
          errors++;
        end else begin
          if (cmd_split.status != cmds[slot].split_status) begin
            $error("slot %0d split status %h, expected %h", slot, cmd_split.status,
                   cmds[slot].split_status);
            errors++;
          end
          if (cmd_split.task_count != cmds[slot].task_count) begin
            $error("slot %0d split count %0d, tasks seen %0d", slot, cmd_split.task_count,
                   cmds[slot].task_count);
            errors++;
          end
          if (cmds[slot].split_status == StsSuccess && expected[slot].size() != 0) begin
            $error("slot %0d split with %0d expected tasks missing", slot, expected[slot].size());
            errors++;
          end
          cmds[slot].done = 1;
        end
      end
    end
  end

  // Buffer port of the testbench (CSR ports of the chunk buffer). Ready is
  // sampled on the falling edge, ahead of the edge that takes the request.
  task automatic buf_write(buf_id_t id, int line, line_t data);
    tb_wr_valid[CbWrCsr]  <= 1'b1;
    tb_wr[CbWrCsr].buf_id <= id;
    tb_wr[CbWrCsr].line   <= line_idx_t'(line);
    tb_wr[CbWrCsr].data   <= data;
    forever begin
      @(negedge clk);
      if (wr_ready[CbWrCsr]) break;
    end
    @(posedge clk);
    tb_wr_valid[CbWrCsr] <= 1'b0;
  endtask

  task automatic buf_read(buf_id_t id, int line, output line_t data);
    tb_rd_valid[CbRdCsr]  <= 1'b1;
    tb_rd[CbRdCsr].buf_id <= id;
    tb_rd[CbRdCsr].line   <= line_idx_t'(line);
    forever begin
      @(negedge clk);
      if (rd_ready[CbRdCsr]) break;
    end
    @(posedge clk);
    tb_rd_valid[CbRdCsr] <= 1'b0;
    repeat (CbReadLatency - 1) @(posedge clk);
    @(negedge clk);
    if (!rd_rsp_valid[CbRdCsr]) begin
      $error("buffer read response not on time");
      errors++;
    end
    data = rd_rsp[CbRdCsr].data;
    @(posedge clk);
  endtask

  initial begin
    tb_wr_valid[CbWrCsr] = 1'b0;
    tb_rd_valid[CbRdCsr] = 1'b0;
    tb_wr[CbWrCsr] = '0;
    tb_rd[CbRdCsr] = '0;
    buf_ref = '0;
    admin_dma_valid = 1'b0;
    admin_dma_req = '0;
    dma_req = '0;
    dma_req_valid = 1'b0;
    dma_rsp_ready = 1'b1;
  end

  // The requester and the checker pause while freeze is set, ahead of a reset
  bit freeze = 0;
  bit checking = 0;
  bit requesting = 0;

  // DMA requester: one request per task, issued as tasks arrive
  bit zero_host_reads = 0;

  always begin
    @(posedge clk);
    if (rst_n && !freeze && dma_wait_q.size() != 0 && !dma_req_valid) begin
      task_new_t t;
      pending_t  p;
      requesting = 1;
      t = dma_wait_q.pop_front();
      p = by_tag[t.tag];
      if (t.kind == KindRead) begin
        // Fill the sectors the host will read with fresh bytes
        if (check_data) begin
          for (int line = 0; line < 64; line++) begin
            if (t.sectors[line/8]) begin
              line_t data;
              for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
              buf_write(t.buf_id, line, data);
            end
          end
        end
        p.op = (zero_host_reads && $urandom % 2 == 0) ? DmaZeroHost : DmaToHost;
      end else begin
        p.op = DmaToBuffer;
      end
      by_tag[t.tag] = p;
      dma_req.tag <= t.tag;
      dma_req.op <= p.op;
      dma_req.buf_id <= t.buf_id;
      dma_req_valid <= 1'b1;
      dma_outstanding++;
      forever begin
        @(negedge clk);
        if (dma_req_ready) break;
      end
      @(posedge clk);
      dma_req_valid <= 1'b0;
      requesting = 0;
    end
  end

  // Response checker
  task_new_t check_q[$];
  status_t check_status[$];

  always @(posedge clk) begin
    if (rst_n && dma_rsp_valid && dma_rsp_ready) begin
      check_q.push_back(by_tag[dma_rsp.tag].t);
      check_status.push_back(dma_rsp.status);
    end
  end

  always begin
    @(posedge clk);
    if (!freeze && check_q.size() != 0) begin
      task_new_t t;
      status_t   status;
      pending_t  p;
      status_t   want;
      t = check_q.pop_front();
      status = check_status.pop_front();
      p = by_tag[t.tag];
      want = task_status(p.slot, p.e);
      if (status != want) begin
        $error("slot %0d chunk %0d at transfer offset %0d: DMA status %h, expected %h", p.slot,
               t.chunk, p.e.xfer_offset, status, want);
        errors++;
      end
      checking = 1;
      if (status == StsSuccess && check_data) check_task_data(p);
      checking = 0;
      dma_outstanding--;
      dma_done_total++;
      by_tag.delete(t.tag);
      release_task(t);
    end
  end

  // Bytes of the task in its buffer against host memory
  task automatic check_task_data(pending_t p);
    int first_sector;
    int mismatches;
    bit any_nonzero;
    any_nonzero  = 0;
    first_sector = 0;
    while (!p.t.sectors[first_sector]) first_sector++;
    mismatches = 0;
    for (int line = 0; line < 64; line++) begin
      if (p.t.sectors[line/8]) begin
        line_t data;
        buf_read(p.t.buf_id, line, data);
        if (data != '0) any_nonzero = 1;
        for (int b = 0; b < 64; b++) begin
          int x;
          byte unsigned want;
          x = p.e.xfer_offset + (line - first_sector * 8) * 64 + b;
          want = (p.op == DmaZeroHost) ? 8'h00 : mem_rd(host_addr(p.slot, x));
          if (p.op == DmaZeroHost) begin
            if (mem_rd(host_addr(p.slot, x)) != 8'h00) mismatches++;
          end else if (data[8*b+:8] != want) begin
            mismatches++;
          end
        end
      end
    end
    if (mismatches != 0) begin
      $error("slot %0d chunk %0d op %0d: %0d bytes differ", p.slot, p.t.chunk, p.op, mismatches);
      errors++;
    end
    if (p.op == DmaToBuffer && buf_nonzero[p.t.buf_id] != any_nonzero) begin
      $error("slot %0d chunk %0d: buf_nonzero %0d, data nonzero %0d", p.slot, p.t.chunk,
             buf_nonzero[p.t.buf_id], any_nonzero);
      errors++;
    end
  endtask

  // Side traffic on the admin buffer from the ports of the other units, with
  // its own model of the buffer, the read latency and the nonzero flag
  localparam buf_id_t AdminBuf = buf_id_t'(Cfg.NumBufs - 1);
  localparam int SideReads[3] = '{CbRdSha, CbRdFlash, CbRdVerify};

  typedef struct {
    int port;
    int line;
    longint due;
    bit known;
    line_t data;
  } side_read_t;

  bit side_traffic = 0;
  bit side_check = 0;
  line_t side_model[64];
  bit side_known[64];
  bit side_nonzero = 0;
  side_read_t side_pending[$];
  int side_read_count = 0;
  int side_write_count = 0;

  function automatic line_t random_line();
    line_t data;
    for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
    if ($urandom % 4 == 0) data = '0;
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_wr_valid[CbWrFlash] <= 1'b0;
      tb_wr[CbWrFlash] <= '0;
      foreach (SideReads[i]) begin
        tb_rd_valid[SideReads[i]] <= 1'b0;
        tb_rd[SideReads[i]] <= '0;
      end
      foreach (side_model[line]) begin
        side_model[line] = '0;
        side_known[line] = 0;
      end
    end else begin
      // Responses due now, and none other
      foreach (SideReads[i]) begin
        int port;
        bit due;
        port = SideReads[i];
        due  = 0;
        foreach (side_pending[k]) begin
          if (side_pending[k].port == port && side_pending[k].due == cycle) begin
            due = 1;
            if (rd_rsp_valid[port] && side_pending[k].known &&
                rd_rsp[port].data != side_pending[k].data) begin
              $error("port %0d read of line %0d returned wrong data", port, side_pending[k].line);
              errors++;
            end
          end
        end
        if (rd_rsp_valid[port] != due) begin
          $error("port %0d read response valid %0d, expected %0d", port, rd_rsp_valid[port], due);
          errors++;
        end
      end
      for (int k = side_pending.size() - 1; k >= 0; k--) begin
        if (side_pending[k].due <= cycle) side_pending.delete(k);
      end

      // Nonzero flag from writes accepted before this cycle
      if (side_check && buf_nonzero[AdminBuf] != side_nonzero) begin
        $error("admin buffer nonzero flag %0d, expected %0d", buf_nonzero[AdminBuf], side_nonzero);
        errors++;
      end

      // Accepted requests
      if (wr_valid[CbWrFlash] && wr_ready[CbWrFlash]) begin
        side_model[wr[CbWrFlash].line] = wr[CbWrFlash].data;
        side_known[wr[CbWrFlash].line] = 1;
        if (wr[CbWrFlash].data != '0) side_nonzero = 1;
        side_write_count++;
        tb_wr_valid[CbWrFlash] <= 1'b0;
      end
      foreach (SideReads[i]) begin
        int port;
        port = SideReads[i];
        if (rd_valid[port] && rd_ready[port]) begin
          side_pending.push_back('{port, int'(rd[port].line), cycle + CbReadLatency,
                                 side_known[rd[port].line], side_model[rd[port].line]});
          side_read_count++;
          tb_rd_valid[port] <= 1'b0;
        end
      end

      // New requests, held until accepted
      if (side_traffic && (!wr_valid[CbWrFlash] || wr_ready[CbWrFlash]) && $urandom % 2 == 0) begin
        tb_wr_valid[CbWrFlash]  <= 1'b1;
        tb_wr[CbWrFlash].buf_id <= AdminBuf;
        tb_wr[CbWrFlash].line   <= line_idx_t'($urandom);
        tb_wr[CbWrFlash].data   <= random_line();
      end
      foreach (SideReads[i]) begin
        int port;
        port = SideReads[i];
        if (side_traffic && (!rd_valid[port] || rd_ready[port]) && $urandom % 2 == 0) begin
          tb_rd_valid[port]  <= 1'b1;
          tb_rd[port].buf_id <= AdminBuf;
          tb_rd[port].line   <= line_idx_t'($urandom);
        end
      end
    end
  end

  task automatic test_chunk_buf();
    side_check   = 1;
    side_traffic = 1;
    test_prp_shapes(16);
    side_traffic = 0;
    repeat (20) @(posedge clk);
    $display("side traffic: %0d writes, %0d reads", side_write_count, side_read_count);
    if (side_write_count < 100 || side_read_count < 300) begin
      $error("too little side traffic");
      errors++;
    end
  endtask

  // Untouched host bytes next to every read command's transfer
  typedef struct {
    longint unsigned addr;
    byte unsigned value;
  } guard_t;

  guard_t guards[$];

  task automatic add_guards(int slot, longint unsigned total);
    longint unsigned first;
    longint unsigned last;
    first = host_addr(slot, 0);
    last  = host_addr(slot, int'(total) - 1);
    for (int i = 1; i <= 8; i++) begin
      if ((first - i) >> 12 == first >> 12) guards.push_back('{first - i, mem_rd(first - i)});
      if ((last + i) >> 12 == last >> 12) guards.push_back('{last + i, mem_rd(last + i)});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Command construction
  // ---------------------------------------------------------------------------
  task automatic add_cmd(task_kind_e kind, int ns, bit fmt4k, longint unsigned slba, int nlb0,
                         int offset1, int list_offset, int chain_every, output int slot);
    cmd_rec_t r;
    longint unsigned total;
    int xfer;
    slot = next_slot++;
    r.c = '0;
    r.c.slot = slot_t'(slot);
    r.c.kind = kind;
    r.c.ns = ns_t'(ns);
    r.c.lba_fmt = fmt4k ? LbaFmt4k : LbaFmt512;
    r.c.slba = slba;
    r.c.nlb = 16'(nlb0);
    r.bad_entry = -1;
    r.bad_list = 0;
    r.split_status = StsSuccess;
    r.task_count = 0;
    r.done = 0;
    cmds[slot] = r;
    expected[slot] = {};
    xfer = 0;
    total = longint'(nlb0 + 1) * (fmt4k ? 4096 : 512);
    if (kind == KindRead || kind == KindWrite) begin
      build_prps(slot, total, offset1, list_offset, chain_every);
    end
    if (kind == KindFlush) begin
      exp_task_t t;
      t.chunk = '0;
      t.sectors = '0;
      t.kind = KindFlush;
      t.xfer_offset = 0;
      t.length = 0;
      expected[slot].push_back(t);
    end else begin
      split_range(slot, slba, nlb0 + 1, fmt4k, kind, xfer);
    end
    if (kind == KindRead) add_guards(slot, total);
  endtask

  // A DSM of random ranges. over_at puts range over_at past the namespace
  // end, by over_by LBAs (0 ends it exactly at the end, which is allowed).
  task automatic add_dsm(int ns, bit fmt4k, int ranges, bit ad, int offset1, bit bad,
                         output int slot, input int over_at = -1, input int over_by = 1,
                         input bit bad_second = 0);
    bit past_end;
    cmd_rec_t r;
    longint unsigned page0;
    longint unsigned page1;
    int xfer;
    slot = next_slot++;
    r.c = '0;
    r.c.slot = slot_t'(slot);
    r.c.kind = KindDealloc;
    r.c.ns = ns_t'(ns);
    r.c.lba_fmt = fmt4k ? LbaFmt4k : LbaFmt512;
    r.c.deallocate = ad;
    r.c.dsm_ranges = 8'(ranges - 1);
    page0 = new_page();
    page1 = new_page();
    r.c.prp1 = page0 + offset1;
    r.c.prp2 = page1;
    r.pages = {page0, page1};
    r.bad_entry = -1;
    r.bad_list = 0;
    r.split_status = StsSuccess;
    r.task_count = 0;
    r.done = 0;
    cmds[slot] = r;
    expected[slot] = {};
    xfer = 0;
    past_end = 0;
    for (int i = 0; i < ranges; i++) begin
      longint unsigned slba;
      int length;
      longint unsigned position;
      slba   = urand(0, 100000);
      length = (i % 5 == 3) ? 0 : urand(1, 40);
      if (i == over_at) begin
        length = urand(1, 40);
        slba   = ns_cfg[ns].size_lbas - length + over_by;
      end
      if (slba + length > ns_cfg[ns].size_lbas) past_end = 1;
      position = offset1 + 16 * i;
      for (int d = 0; d < 16; d++) begin
        longint unsigned value;
        longint unsigned addr;
        addr = (position + d < 4096) ? page0 + position + d : page1 + position + d - 4096;
        value = (d < 4) ? 32'h0 : (d < 8) ? length >> (8 * (d - 4)) : slba >> (8 * (d - 8));
        mem[addr] = byte'(value);
      end
      if (ad) split_range(slot, slba, length, fmt4k, KindDealloc, xfer);
    end
    // A list that fails its check creates no task
    if (ad && past_end) begin
      expected[slot] = {};
      cmds[slot].split_status = StsLbaOutOfRange;
    end
    if (bad || (bad_second && offset1 + 16 * ranges > 4096)) begin
      if (bad) bad_read_page[page0>>12] = 1;
      else bad_read_page[page1>>12] = 1;
      if (ad) begin
        expected[slot] = {};
        cmds[slot].split_status = StsDataTransferError;
      end
    end
  endtask

  task automatic wait_done(int budget);
    int waited;
    waited = 0;
    forever begin
      bit all;
      all = cmd_q.size() == 0 && !cmd_valid;
      foreach (cmds[slot]) if (!cmds[slot].done) all = 0;
      if (all && dma_wait_q.size() == 0 && dma_outstanding == 0 && check_q.size() == 0) break;
      @(posedge clk);
      waited++;
      if (waited > budget) begin
        foreach (cmds[slot]) if (!cmds[slot].done) $display("slot %0d not split", slot);
        $display("%0d commands queued, %0d tasks waiting for DMA, %0d DMA outstanding",
                 cmd_q.size(), dma_wait_q.size(), dma_outstanding);
        $display("requesting %0d checking %0d, %0d responses to check, %0d releases queued",
                 requesting, checking, check_q.size(), release_q.size());
        $fatal(1, "commands did not finish in %0d cycles", budget);
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic check_guards();
    foreach (guards[i]) begin
      if (mem_rd(guards[i].addr) != guards[i].value) begin
        $error("host byte %h outside a transfer was written", guards[i].addr);
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic random_prp_cmd(task_kind_e kind, int ns);
    int slot;
    bit fmt4k;
    int nlb0;
    int offset1;
    int list_offset;
    int chain_every;
    int shape;
    fmt4k = $urandom % 2;
    shape = urand(0, 5);
    offset1 = ($urandom % 2) ? 0 : 4 * urand(1, 1023);
    // 512 B to 128 KiB
    nlb0 = fmt4k ? urand(0, 31) : urand(0, 255);
    if (shape == 0) nlb0 = fmt4k ? 0 : urand(0, 7);
    list_offset = ($urandom % 2) ? 0 : 8 * urand(1, 511);
    chain_every = (shape == 5) ? urand(2, 5) : 0;
    add_cmd(kind, ns, fmt4k, urand(0, 50000), nlb0, offset1, list_offset, chain_every, slot);
    cmd_q.push_back(cmds[slot].c);
  endtask

  task automatic test_prp_shapes(int count);
    for (int i = 0; i < count; i++) begin
      random_prp_cmd(($urandom % 2) ? KindWrite : KindRead, urand(0, 3));
      if (i % 8 == 7) wait_done(200000);
    end
    wait_done(200000);
    check_guards();
  endtask

  task automatic test_fixed_shapes();
    int slot;
    // single page, two pages, one list page, chained list, list with offset, each format
    int offsets[4] = '{0, 4, 2048, 4092};
    foreach (offsets[o]) begin
      for (int fmt = 0; fmt < 2; fmt++) begin
        add_cmd(KindWrite, 0, fmt, 3, fmt ? 0 : 4, offsets[o], 0, 0, slot);
        cmd_q.push_back(cmds[slot].c);
        add_cmd(KindRead, 1, fmt, 5, fmt ? 1 : 13, offsets[o], 0, 0, slot);
        cmd_q.push_back(cmds[slot].c);
        add_cmd(KindWrite, 2, fmt, 7, fmt ? 9 : 77, offsets[o], 0, 0, slot);
        cmd_q.push_back(cmds[slot].c);
        add_cmd(KindRead, 3, fmt, 9, fmt ? 31 : 255, offsets[o], 4064, 0, slot);
        cmd_q.push_back(cmds[slot].c);
        add_cmd(KindWrite, 0, fmt, 1, fmt ? 31 : 255, offsets[o], 0, 3, slot);
        cmd_q.push_back(cmds[slot].c);
        add_cmd(KindRead, 1, fmt, 1, fmt ? 20 : 170, offsets[o], 8 * 300, 0, slot);
        cmd_q.push_back(cmds[slot].c);
        wait_done(200000);
      end
    end
    check_guards();
  endtask

  task automatic test_zero_dealloc();
    int slot;
    for (int i = 0; i < 6; i++) begin
      add_cmd(KindZeroes, i % 4, i % 2, urand(0, 5000), urand(0, 40), 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
      add_cmd(KindFlush, i % 4, i % 2, 0, 0, 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
      add_dsm(i % 4, i % 2, urand(1, 40), 1, 4 * urand(0, 1023), 0, slot);
      cmd_q.push_back(cmds[slot].c);
      add_dsm(i % 4, i % 2, urand(1, 4), 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    add_dsm(2, 0, 256, 1, 4092, 0, slot);
    cmd_q.push_back(cmds[slot].c);
    zero_host_reads = 1;
    for (int i = 0; i < 6; i++) random_prp_cmd(KindRead, i % 4);
    wait_done(400000);
    zero_host_reads = 0;
  endtask

  task automatic test_errors();
    int slot;
    // PRP1 not dword aligned
    add_cmd(KindWrite, 0, 0, 10, 15, 0, 0, 0, slot);
    cmds[slot].c.prp1 = cmds[slot].c.prp1 + 2;
    cmds[slot].split_status = StsInvalidPrpOffset;
    expected[slot] = {};
    cmd_q.push_back(cmds[slot].c);
    // List entry with an offset
    add_cmd(KindWrite, 1, 1, 10, 9, 0, 0, 0, slot);
    cmds[slot].bad_entry = 4;
    mem_wr64(cmds[slot].c.prp2 + 8 * 4, cmds[slot].pages[5] + 64'h200);
    cmd_q.push_back(cmds[slot].c);
    add_cmd(KindRead, 2, 1, 10, 9, 512, 0, 0, slot);
    cmds[slot].bad_entry = 2;
    mem_wr64(cmds[slot].c.prp2 + 8 * 2, cmds[slot].pages[3] + 64'h8);
    cmd_q.push_back(cmds[slot].c);
    // AXI error on data
    add_cmd(KindWrite, 3, 1, 10, 5, 256, 0, 0, slot);
    bad_read_page[cmds[slot].pages[2]>>12] = 1;
    cmd_q.push_back(cmds[slot].c);
    add_cmd(KindRead, 0, 1, 10, 5, 0, 0, 0, slot);
    bad_write_page[cmds[slot].pages[3]>>12] = 1;
    cmd_q.push_back(cmds[slot].c);
    // AXI error on a list read
    add_cmd(KindWrite, 1, 0, 10, 100, 0, 0, 0, slot);
    bad_read_page[cmds[slot].c.prp2>>12] = 1;
    cmds[slot].bad_list = 1;
    cmd_q.push_back(cmds[slot].c);
    // Range list read error
    add_dsm(2, 0, 8, 1, 0, 1, slot);
    cmd_q.push_back(cmds[slot].c);
    wait_done(200000);
  endtask

  // AXI errors on PRP list pages, first or chained, among good commands of
  // every namespace. Only the tasks that need an entry of a bad list page get
  // Data Transfer Error, and every command is split and answered.
  task automatic test_list_error();
    int bad_lists;
    bad_lists = 0;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 12; i++) begin
        int slot;
        bit fmt4k;
        int nlb0;
        int offset1;
        int list_offset;
        int chain_every;
        fmt4k = $urandom % 2;
        nlb0 = fmt4k ? urand(2, 31) : urand(16, 255);
        offset1 = ($urandom % 2) ? 0 : 4 * urand(1, 1023);
        list_offset = ($urandom % 2) ? 0 : 8 * urand(1, 400);
        chain_every = ($urandom % 3 == 0) ? urand(2, 5) : 0;
        add_cmd(($urandom % 2) ? KindWrite : KindRead, urand(0, 3), fmt4k, urand(0, 50000), nlb0,
                offset1, list_offset, chain_every, slot);
        if (cmds[slot].pages.size() > 2 && $urandom % 3 == 0) begin
          bad_read_page[cmds[slot].c.prp2>>12] = 1;
          cmds[slot].bad_list = 1;
          bad_lists++;
        end
        cmd_q.push_back(cmds[slot].c);
      end
      wait_done(200000);
    end
    check_guards();
    if (bad_lists == 0) begin
      $error("no list read error was planted");
      errors++;
    end
  endtask

  // True once every command from first to next_slot - 1 has been split
  function automatic bit slots_split(int first);
    for (int s = first; s < next_slot; s++) if (!cmds[s].done) return 0;
    return 1;
  endfunction

  task automatic writes_beside_dsm(int dsm_slot, int budget);
    int first;
    int slot;
    int waited;
    first = next_slot;
    for (int i = 0; i < 8; i++) begin
      // One or two chunks each, so buffers never run short
      add_cmd(KindWrite, 1 + i % 3, 1, urand(0, 5000), urand(0, 1), 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    waited = 0;
    while (!slots_split(
        first
    ) && waited < budget) begin
      @(posedge clk);
      waited++;
    end
    if (!slots_split(first)) begin
      $error("writes of other namespaces wait behind a DSM range list");
      errors++;
    end
    if (cmds[dsm_slot].done) begin
      $error("the slow DSM finished early, so the test shows nothing");
      errors++;
    end
  endtask

  // Every range is checked before the first task: one range past the end
  // fails the whole DSM with no task, one ending exactly at the end passes,
  // and a list read error on either page gives Data Transfer Error with no
  // task. A list read in namespace 0 that takes 3,000 cycles per read holds up
  // no other namespace, neither while it is checked nor while its tasks are
  // created.
  task automatic test_dsm_check();
    int slot;
    int dsm_slot;
    int waited;
    for (int i = 0; i < 8; i++) begin
      int ranges;
      int offset;
      ranges = urand(1, 256);
      offset = 4 * urand(0, 1023);
      add_dsm(i % 4, i % 2, ranges, 1, offset, 0, slot, urand(0, ranges - 1), urand(1, 3));
      cmd_q.push_back(cmds[slot].c);
      add_dsm(i % 4, i % 2, ranges, 1, offset, 0, slot, urand(0, ranges - 1), 0);
      cmd_q.push_back(cmds[slot].c);
      add_dsm(i % 4, i % 2, urand(200, 256), 1, 4 * urand(800, 1023), 0, slot, -1, 1, 1);
      cmd_q.push_back(cmds[slot].c);
      add_dsm(i % 4, i % 2, urand(1, 256), 1, 4 * urand(0, 1023), (i % 4) == 1, slot);
      cmd_q.push_back(cmds[slot].c);
      random_prp_cmd(KindWrite, i % 4);
    end
    wait_done(400000);

    range_extra_latency = 3000;
    add_dsm(0, 1, 12, 1, 4 * urand(0, 1023), 0, dsm_slot);
    cmd_q.push_back(cmds[dsm_slot].c);
    repeat (20) @(posedge clk);
    writes_beside_dsm(dsm_slot, 2500);
    waited = 0;
    while (cmds[dsm_slot].task_count == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    writes_beside_dsm(dsm_slot, 2500);
    wait_done(200000);
    range_extra_latency = 0;
  endtask

  // Namespace 1 has no buffers: its writes wait while namespace 0 goes on
  task automatic test_ns_round_robin();
    int slot;
    int first_slot;
    ns_cfg[1].buf_floor = 0;
    glb_cfg.shared_bufs = 0;
    ns_cfg[0].buf_floor = 8;
    repeat (3) @(posedge clk);
    first_slot = next_slot;
    for (int i = 0; i < 3; i++) begin
      add_cmd(KindWrite, 1, 1, 100, 7, 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    for (int i = 0; i < 8; i++) begin
      add_cmd(KindWrite, 0, 1, 200, 3, 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    repeat (20000) @(posedge clk);
    for (int s = first_slot; s < first_slot + 3; s++) begin
      if (cmds[s].task_count != 0) begin
        $error("namespace 1 created tasks without buffers");
        errors++;
      end
    end
    for (int s = first_slot + 3; s < next_slot; s++) begin
      if (!cmds[s].done) begin
        $error("namespace 0 blocked behind namespace 1 (slot %0d)", s);
        errors++;
      end
    end
    ns_cfg[1].buf_floor = 4;
    wait_done(200000);
    ns_cfg[0].buf_floor = 0;
    ns_cfg[1].buf_floor = 0;
    glb_cfg.shared_bufs = 9'(Cfg.NumBufs - 1);
  endtask

  // Long host read stream without back-pressure
  task automatic test_throughput();
    int slot;
    longint lines;
    longint first;
    longint last;
    real rate;
    backpressure = 0;
    check_data = 0;
    host_min_latency = 40;
    host_max_latency = 40;
    for (int i = 0; i < 48; i++) begin
      add_cmd(KindWrite, i % 4, 1, 64 * i, 7, 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    lines = 0;
    first = -1;
    last  = 0;
    fork
      begin
        forever begin
          @(posedge clk);
          if (wr_valid[CbWrHost] && wr_ready[CbWrHost]) begin
            if (first < 0) first = cycle;
            last = cycle;
            lines++;
          end
        end
      end
      wait_done(200000);
    join_any
    disable fork;
    rate = 64.0 * lines / real'(last - first + 1);
    $display("throughput: %0d lines in %0d cycles, %0.1f bytes per cycle", lines, last - first + 1,
             rate);
    if (rate < 60.0) begin
      $error("host read stream below 64 bytes per cycle: %0.1f", rate);
      errors++;
    end

    // Host write stream of the same size, reported only
    for (int i = 0; i < 48; i++) begin
      add_cmd(KindRead, i % 4, 1, 64 * i, 7, 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    lines = 0;
    first = -1;
    last  = 0;
    fork
      begin
        forever begin
          @(posedge clk);
          if (host_w_valid && host_w_ready) begin
            if (first < 0) first = cycle;
            last = cycle;
            lines++;
          end
        end
      end
      wait_done(200000);
    join_any
    disable fork;
    rate = 64.0 * lines / real'(last - first + 1);
    $display("host write stream: %0d beats in %0d cycles, %0.1f bytes per cycle", lines,
             last - first + 1, rate);
  endtask

  // Testbench state of everything the design forgets in a reset
  task automatic clear_models();
    cmd_q.delete();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    w_count = 0;
    release_q.delete();
    dma_wait_q.delete();
    check_q.delete();
    check_status.delete();
    by_tag.delete();
    dma_outstanding = 0;
    foreach (tag_busy[t]) tag_busy[t] = 0;
    foreach (buf_owned[b]) buf_owned[b] = 0;
    foreach (cmds[slot]) begin
      cmds[slot].done = 1;
      expected[slot].delete();
    end
  endtask

  // Resets in mid-traffic, each followed by an admin move offered in the first
  // cycle after reset and a fresh batch of commands checked to the end
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      int waited;
      for (int i = 0; i < 12; i++)
      random_prp_cmd(($urandom % 2) ? KindWrite : KindRead, urand(0, 3));
      repeat (urand(200, 3000)) @(posedge clk);
      freeze = 1;
      waited = 0;
      while ((checking || requesting) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      $display(
          "reset at cycle %0d: %0d DMA requests outstanding, %0d read bursts, %0d write bursts",
          cycle, dma_outstanding, rd_q.size(), aw_q.size());
      rst_n <= 1'b0;
      @(posedge clk);
      clear_models();
      repeat (3) @(posedge clk);
      admin_dma_req.to_host <= 1'b0;
      admin_dma_req.prp1 <= new_page() + 64'h40;
      admin_dma_req.prp2 <= new_page();
      admin_dma_req.length <= 13'd4096;
      admin_dma_req.buf_id <= buf_id_t'(Cfg.NumBufs - 1);
      admin_dma_valid <= 1'b1;
      rst_n <= 1'b1;
      @(posedge clk);
      freeze = 0;
      if (admin_dma_ready) begin
        $error("admin request taken in the first cycle after reset");
        errors++;
      end
      admin_handshake();
      if (admin_dma_rsp.status != StsSuccess) begin
        $error("admin move after reset failed");
        errors++;
      end
      repeat (Cfg.NumBufs + 5) @(posedge clk);
      for (int i = 0; i < 12; i++)
      random_prp_cmd(($urandom % 2) ? KindWrite : KindRead, urand(0, 3));
      wait_done(200000);
    end
    check_guards();
  endtask

  task automatic admin_handshake();
    forever begin
      @(negedge clk);
      if (admin_dma_ready) break;
    end
    @(posedge clk);
    admin_dma_valid <= 1'b0;
    forever begin
      @(negedge clk);
      if (admin_dma_rsp_valid) break;
    end
    @(posedge clk);
  endtask

  task automatic test_admin();
    for (int i = 0; i < 6; i++) begin
      longint unsigned page0;
      longint unsigned page1;
      int offset;
      int length;
      line_t data;
      int mismatches;
      page0  = new_page();
      page1  = new_page();
      offset = 4 * urand(0, 1023);
      length = 64 * urand(1, 64);
      // host to buffer
      @(posedge clk);
      admin_dma_req.to_host <= 1'b0;
      admin_dma_req.prp1 <= page0 + offset;
      admin_dma_req.prp2 <= page1;
      admin_dma_req.length <= 13'(length);
      admin_dma_req.buf_id <= buf_id_t'(Cfg.NumBufs - 1);
      admin_dma_valid <= 1'b1;
      admin_handshake();
      if (admin_dma_rsp.status != StsSuccess) begin
        $error("admin move failed");
        errors++;
      end
      mismatches = 0;
      for (int line = 0; line < length / 64; line++) begin
        buf_read(buf_id_t'(Cfg.NumBufs - 1), line, data);
        for (int b = 0; b < 64; b++) begin
          longint unsigned position;
          position = offset + 64 * line + b;
          if (data[8*b+:8] != mem_rd(position < 4096 ? page0 + position : page1 + position - 4096))
            mismatches++;
        end
      end
      if (mismatches != 0) begin
        $error("admin data to buffer: %0d bytes differ", mismatches);
        errors++;
      end
      // buffer back to other host pages
      page0 = new_page();
      page1 = new_page();
      @(posedge clk);
      admin_dma_req.to_host <= 1'b1;
      admin_dma_req.prp1 <= page0 + offset;
      admin_dma_req.prp2 <= page1;
      admin_dma_valid <= 1'b1;
      admin_handshake();
      mismatches = 0;
      for (int line = 0; line < length / 64; line++) begin
        buf_read(buf_id_t'(Cfg.NumBufs - 1), line, data);
        for (int b = 0; b < 64; b++) begin
          longint unsigned position;
          position = offset + 64 * line + b;
          if (data[8*b+:8] != mem_rd(position < 4096 ? page0 + position : page1 + position - 4096))
            mismatches++;
        end
      end
      if (mismatches != 0) begin
        $error("admin data to host: %0d bytes differ", mismatches);
        errors++;
      end
    end
  endtask

  // Trace of the host channels with +trace
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && host_ar_valid && host_ar_ready)
      $display("%0d AR id %0d addr %h len %0d", cycle, host_ar.id, host_ar.addr, host_ar.len);
    if (trace && host_r_valid && host_r_ready)
      $display("%0d R id %0d last %0d resp %0d", cycle, host_r.id, host_r.last, host_r.resp);
  end

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = Watchdog * 10;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test did not end after %0d cycles", limit);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "prp_shapes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    glb_cfg = '0;
    glb_cfg.shared_bufs = 9'(Cfg.NumBufs - 1);
    for (int ns = 0; ns < int'(Ns); ns++) begin
      ns_cfg[ns] = '0;
      ns_cfg[ns].size_lbas = 48'd1_000_000;
      ns_blocked[ns] = 0;
    end
    for (int t = 0; t < int'(Tags); t++) tag_busy[t] = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cfg.NumBufs + 5) @(posedge clk);

    case (test_name)
      "prp_shapes": begin
        test_fixed_shapes();
        test_prp_shapes(40);
      end
      "zero_dealloc": test_zero_dealloc();
      "errors": test_errors();
      "list_error": test_list_error();
      "dsm_check": test_dsm_check();
      "ns_round_robin": test_ns_round_robin();
      "throughput": test_throughput();
      "admin": test_admin();
      "chunk_buf": test_chunk_buf();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (50) @(posedge clk);
    if (!dma_idle) begin
      $error("dma_idle low after the test");
      errors++;
    end
    $display("%s: %0d tasks, %0d splits, %0d DMA responses, %0d read beats", test_name,
             tasks_total, splits_total, dma_done_total, r_beats);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
