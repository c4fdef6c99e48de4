// Unit testbench of cbg_prp_dma with cbg_chunk_buf
module tb_prp_dma #(
    parameter int unsigned Sgl = 0
);
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;

  function automatic cbg_cfg_t layout_cfg(int unsigned sgl);
    cbg_cfg_t cfg;
    cfg = CbgCfgLayout;
    cfg.Sgl = sgl;
    return cfg;
  endfunction

  localparam cbg_cfg_t Cfg = layout_cfg(Sgl);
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
  typedef logic [$clog2(Cfg.HostReadBeats+1)-1:0] room_t;
  room_t host_ar_room;
  int room_left;
  int host_read_beats;
  bit bound_reads;
  bit bound_swings;
  int read_bound_top;
  int read_bound;
  int read_bound_target;
  int room_short_cycles;
  int bound_falls;
  int bound_held;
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
  logic seq_buf_ref_valid;
  buf_ref_t seq_buf_ref;
  logic dma_buf_ref_valid;
  logic dma_buf_ref_ready;
  buf_ref_t dma_buf_ref;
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
      .host_ar_room       (host_ar_room),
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
      .buf_ref_valid      (dma_buf_ref_valid),
      .buf_ref_ready      (dma_buf_ref_ready),
      .buf_ref            (dma_buf_ref),
      .dma_idle           (dma_idle)
  );

  // Buffer references of the sequencer model, and the DMA unit's returns of
  // range-list buffers in cycles without one, as the top level merges them
  assign buf_ref_valid = seq_buf_ref_valid || dma_buf_ref_valid;
  assign buf_ref = seq_buf_ref_valid ? seq_buf_ref : dma_buf_ref;
  assign dma_buf_ref_ready = !seq_buf_ref_valid;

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
  bit trace;
  int host_min_latency = 4;
  int host_max_latency = 60;
  int backpressure = 1;
  int task_ready_pct = 80;
  int range_extra_latency = 0;
  int list_extra_latency = 0;
  int ar_every = 0;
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
  // Extra read latency of chosen pages, for slow lists
  int slow_read_page[longint unsigned];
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

  // Memory of SGL commands. Lists and data blocks have regions of their own,
  // and every list beat and data beat knows the command that named it.
  localparam longint unsigned PrpBase = 64'h0000_0010_0000_0000;
  localparam longint unsigned SglListBase = 64'h0000_0030_0000_0000;
  localparam longint unsigned SglDataBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned SglDataEnd = 64'h0000_0050_0000_0000;

  longint unsigned sgl_list_next = SglListBase;
  longint unsigned sgl_data_next = SglDataBase;
  int list_beat_owner[longint unsigned];
  int data_beat_owner[longint unsigned];
  longint unsigned sgl_writable[longint unsigned];

  function automatic bit in_list_region(longint unsigned addr);
    return addr >= SglListBase && addr < SglDataBase;
  endfunction

  function automatic bit in_data_region(longint unsigned addr);
    return addr >= SglDataBase && addr < SglDataEnd;
  endfunction

  function automatic bit sgl_read_id(int id);
    return id >= int'(SglWalkFirstId) && id < int'(SglDataFirstId) + int'(SglCtxs);
  endfunction

  function automatic bit list_read_id(int id);
    return id >= int'(SglWalkFirstId) && id < int'(SglDataFirstId);
  endfunction

  function automatic bit sgl_write_id(int id);
    return id >= int'(SglWriteFirstId) && id < int'(SglWriteFirstId) + int'(SglCtxs);
  endfunction

  // Data reads of SGL tasks in issue order, for the error mark test
  typedef struct {
    int id;
    int slot;
  } data_read_t;

  data_read_t data_read_log[$];

  // Host side of an SGL read: the list reads use the walker and resolver IDs
  // and stay inside the segments, data reads use the data IDs
  function automatic void check_sgl_read(int id, longint unsigned addr, int beats);
    longint unsigned beat;
    beat = addr & ~64'h3f;
    if (in_list_region(addr)) begin
      if (!list_read_id(id)) begin
        $error("list read at %h on ID %0d", addr, id);
        errors++;
      end
      for (int i = 0; i < beats; i++) begin
        if (!list_beat_owner.exists(beat + 64 * i)) begin
          $error("list read at %h outside every segment", beat + 64 * i);
          errors++;
        end
      end
    end else if (in_data_region(addr)) begin
      if (id < int'(SglDataFirstId) || id >= int'(SglDataFirstId) + int'(SglCtxs)) begin
        $error("SGL data read at %h on ID %0d", addr, id);
        errors++;
      end
      if (data_beat_owner.exists(beat)) data_read_log.push_back('{id, data_beat_owner[beat]});
    end else if (sgl_read_id(id)) begin
      $error("read on SGL ID %0d at %h outside SGL memory", id, addr);
      errors++;
    end
    if (addr < PrpBase || addr >= SglDataEnd) begin
      $error("read at %h, which no command names", addr);
      errors++;
    end
  endfunction

  function automatic void check_sgl_write(int id, longint unsigned addr);
    if (in_list_region(addr)) begin
      $error("write into an SGL list at %h", addr);
      errors++;
    end else if (in_data_region(addr)) begin
      if (!sgl_write_id(id)) begin
        $error("SGL data write at %h on ID %0d", addr, id);
        errors++;
      end
    end else if (sgl_write_id(id)) begin
      $error("write on SGL ID %0d at %h outside SGL memory", id, addr);
      errors++;
    end
    if (addr < PrpBase || addr >= SglDataEnd) begin
      $error("write at %h, which no command names", addr);
      errors++;
    end
  endfunction

  // Only the Data Block bytes of SGL reads may be written
  function automatic bit sgl_byte_writable(longint unsigned addr);
    longint unsigned beat;
    beat = addr & ~64'h3f;
    if (!sgl_writable.exists(beat)) return 0;
    return sgl_writable[beat][addr&63];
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

  // With +read_room=N the read room is kept as the host AXI mux keeps it:
  // a bound of N beats (96 when no N is given) less the beats asked for and
  // not yet returned. With +room_swing as well the bound moves between one
  // 4 KiB burst (64 beats, the lowest bound of the specification) and N, and
  // a fall waits while a read is offered and not taken, as in the mux.
  // Without +read_room every read fits.
  localparam int unsigned LowestBound = 64;

  initial begin
    bound_reads  = $test$plusargs("read_room");
    bound_swings = $test$plusargs("room_swing");
    if (!$value$plusargs("read_room=%d", read_bound_top)) read_bound_top = 96;
    if (bound_reads && (read_bound_top < int'(LowestBound) ||
                        read_bound_top > int'(Cfg.HostReadBeats)))
      $fatal(
          1, "+read_room=%0d outside %0d to %0d", read_bound_top, LowestBound, Cfg.HostReadBeats
      );
  end

  assign room_left = (read_bound > host_read_beats) ? read_bound - host_read_beats : 0;
  assign host_ar_room = bound_reads ? room_t'(room_left) : '1;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_read_beats <= 0;
      read_bound <= read_bound_top;
      read_bound_target <= read_bound_top;
    end else if (bound_reads) begin
      automatic int taken = host_ar_valid && host_ar_ready ? int'(host_ar.len) + 1 : 0;
      host_read_beats <= host_read_beats + taken - int'(host_r_valid && host_r_ready);

      // The unit offers only what fits in the room it sees, so the count
      // passes the bound only after the bound has fallen
      if (host_ar_valid && int'(host_ar.len) >= int'(host_ar_room)) begin
        $error("read of %0d beats offered with a room of %0d", host_ar.len + 1, host_ar_room);
        errors++;
      end
      if (taken != 0 && host_read_beats + taken > read_bound) begin
        $error("%0d host read beats outstanding after a read, bound %0d", host_read_beats + taken,
               read_bound);
        errors++;
      end
      if (host_read_beats > read_bound_top) begin
        $error("%0d host read beats outstanding, largest bound %0d", host_read_beats,
               read_bound_top);
        errors++;
      end
      if (int'(host_ar_room) < int'(LowestBound)) room_short_cycles++;

      // Bound swings
      if (bound_swings && $urandom_range(255) == 0)
        read_bound_target <= urand(LowestBound, read_bound_top);
      if (read_bound_target >= read_bound || !(host_ar_valid && !host_ar_ready))
        read_bound <= read_bound_target;
      if (read_bound_target < read_bound) begin
        if (host_ar_valid && !host_ar_ready) bound_held++;
        else bound_falls++;
      end
    end
  end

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
        if (list_read_id(host_ar.id)) burst.ready_at += list_extra_latency;
        if (slow_read_page.exists(host_ar.addr >> 12))
          burst.ready_at += slow_read_page[host_ar.addr>>12];
        burst.error = bad_read_page.exists(host_ar.addr >> 12);
        if (((host_ar.addr & 64'hfff) + 64 * host_ar.len) >= 4096 + (host_ar.addr & 63)) begin
          $error("read burst crosses a page: %h len %0d", host_ar.addr, host_ar.len);
          errors++;
        end
        check_sgl_read(host_ar.id, host_ar.addr, host_ar.len + 1);
        note_read_start(host_ar.addr, cycle);
        rd_q.push_back(burst);
      end
      if (ar_every != 0) host_ar_ready <= cycle % ar_every == 0;
      else host_ar_ready <= backpressure ? ($urandom % 4 != 0) : 1'b1;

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
  longint w_cycle_q[$];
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
        check_sgl_write(host_aw.id, host_aw.addr);
        aw_q.push_back(burst);
      end
      // W may run ahead of its AW, so beats wait here for their burst
      if (host_w_valid && host_w_ready) begin
        w_q.push_back(host_w);
        w_cycle_q.push_back(cycle);
      end
      while (w_q.size() != 0 && aw_q.size() != 0) begin
        longint unsigned base;
        haxi_w_t beat;
        beat = w_q.pop_front();
        if (w_count == 0) note_write_start(aw_q[0].addr, w_cycle_q[0]);
        void'(w_cycle_q.pop_front());
        base = (aw_q[0].addr & ~64'h3f) + 64 * w_count;
        for (int b = 0; b < 64; b++) begin
          if (beat.strb[b]) begin
            if (base + b < aw_q[0].addr || ((base + b) >> 12) != (aw_q[0].addr >> 12)) begin
              $error("strobe outside the burst at %h", base + b);
              errors++;
            end
            if (in_data_region(base + b) && !sgl_byte_writable(base + b)) begin
              $error("write to host byte %h, which no Data Block of a read names", base + b);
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
  // Transfer bytes laid on one Data Block or Bit Bucket, with the count of
  // list descriptors taken up to it
  typedef struct {
    longint unsigned start;
    longint unsigned length;
    longint unsigned addr;
    bit bucket;
    int count;
  } sgl_extent_t;

  typedef struct {
    cmd_t c;
    longint unsigned pages[$];
    int bad_entry;
    bit bad_list;
    bit expect_split_error;
    status_t split_status;
    int task_count;
    bit done;
    int responses;
    int planned;
    sgl_extent_t extents[$];
    bit walk_fails;
    status_t walk_status;
    longint unsigned walk_fail_at;
    int walk_fail_count;
  } cmd_rec_t;

  typedef struct {
    chunk_t chunk;
    sector_mask_t sectors;
    task_kind_e kind;
    int xfer_offset;
    int length;
    status_t sgl_status;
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
    if (cmds[slot].c.sgl) return t.sgl_status;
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
  // SGL lists: builder, reference walk and expected results
  // ---------------------------------------------------------------------------
  localparam int FaultNone = 0;
  localparam int FaultType = 1;
  localparam int FaultSubtype = 2;
  localparam int FaultBucket = 3;
  localparam int FaultGranAddr = 4;
  localparam int FaultGranLength = 5;
  localparam int FaultSegAlign = 6;
  localparam int FaultSegLength = 7;
  localparam int FaultSegZero = 8;
  localparam int FaultSegMiddle = 9;
  localparam int FaultSegInLast = 10;
  localparam int FaultShort = 11;
  localparam int FaultLoop = 12;
  localparam int FaultByteFree = 13;
  localparam int FaultListAxi = 14;
  localparam int FaultDataAxi = 15;
  localparam int Faults = 16;

  // Where a fault goes: anywhere, before the last task (found by the walk at
  // task creation), in the last task (found at DMA time), or at byte 0
  localparam int WhereAny = 0;
  localparam int WhereCreation = 1;
  localparam int WhereLast = 2;
  localparam int WhereFirst = 3;

  localparam int Sgl1List = 0;
  localparam int Sgl1Data = 1;
  localparam int Sgl1Bucket = 2;

  typedef struct {
    int sgl1;
    int style;
    int max_items;
    bit final_last;
    bit buckets;
    bit zeros;
    bit extra;
    int fault;
    int where;
  } sgl_shape_t;

  // One descriptor of the list being built. A pointer names the segment it
  // leads to, and its address and length are filled in once segments are placed.
  typedef struct {
    logic [3:0] sgl_type;
    logic [3:0] subtype;
    longint unsigned addr;
    longint unsigned length;
    int seg;
    int item;
    int target;
    int addr_skew;
    bit own_length;
  } sgl_item_t;

  sgl_item_t sgl_items[$];
  int seg_start[$];
  sgl_item_t plan[$];
  sgl_item_t plan_sgl1;
  int plan_segs;
  bit plan_bad[int];
  int alloc_slot;
  int fault_item;
  longint unsigned fault_pos;

  // Coverage of the shapes the random builder made
  int shape_seen[string];

  function automatic void note_shape(string name);
    if (shape_seen.exists(name)) shape_seen[name]++;
    else shape_seen[name] = 1;
  endfunction

  function automatic sgl_desc_t make_desc(logic [3:0] sgl_type, longint unsigned addr,
                                          longint unsigned length);
    sgl_desc_t desc;
    desc = '0;
    desc.sgl_type = sgl_type;
    desc.subtype = SglSubAddress;
    desc.addr = addr;
    desc.length = 32'(length);
    return desc;
  endfunction

  function automatic void desc_wr(longint unsigned addr, sgl_desc_t desc);
    for (int i = 0; i < 16; i++) mem[addr+i] = desc[8*i+:8];
  endfunction

  function automatic sgl_desc_t desc_rd(longint unsigned addr);
    sgl_desc_t desc;
    for (int i = 0; i < 16; i++) desc[8*i+:8] = mem_rd(addr + i);
    return desc;
  endfunction

  function automatic sgl_item_t data_item(logic [3:0] sgl_type, longint unsigned addr,
                                          longint unsigned length);
    sgl_item_t item;
    item.sgl_type = sgl_type;
    item.subtype = SglSubAddress;
    item.addr = addr;
    item.length = length;
    item.seg = 0;
    item.item = -1;
    item.target = -1;
    item.addr_skew = 0;
    item.own_length = 0;
    return item;
  endfunction

  function automatic sgl_item_t pointer_item(logic [3:0] sgl_type, int target, int seg);
    sgl_item_t item;
    item = data_item(sgl_type, 0, 0);
    item.target = target;
    item.seg = seg;
    return item;
  endfunction

  // Data block at a dword offset after a gap that no piece names. Some blocks
  // start just before a page end so that they cross it.
  function automatic longint unsigned sgl_data_alloc(longint unsigned length);
    longint unsigned addr;
    longint unsigned page_end;
    addr = sgl_data_next + 4 * urand(1, 24);
    page_end = ((addr >> 12) + 1) << 12;
    if (page_end - addr > 256 && $urandom % 4 == 0) addr = page_end - 4 * urand(1, 64);
    sgl_data_next = addr + length;
    for (longint unsigned beat = addr & ~64'h3f; beat < addr + length; beat += 64)
    data_beat_owner[beat] = alloc_slot;
    return addr;
  endfunction

  // Data block alone in a page, so that the page can answer with an error
  function automatic longint unsigned sgl_data_alloc_page(longint unsigned length);
    longint unsigned addr;
    addr = (((sgl_data_next >> 12) + 1) << 12) + 4 * urand(0, 15);
    sgl_data_next = ((addr + length + 4095) >> 12) << 12;
    for (longint unsigned beat = addr & ~64'h3f; beat < addr + length; beat += 64)
    data_beat_owner[beat] = alloc_slot;
    return addr;
  endfunction

  // Room for a segment at a qword offset, in beats of its own. A bad segment
  // gets a page of its own that answers reads with an error.
  function automatic longint unsigned sgl_list_alloc(int count, bit bad);
    longint unsigned addr;
    longint unsigned bytes;
    longint unsigned page_end;
    bytes = 16 * count;
    if (bad) begin
      addr = (((sgl_list_next >> 12) + 1) << 12) + 8 * urand(0, 15);
      if ((addr & 64'hfff) + bytes > 4096) $fatal(1, "bad segment of %0d descriptors", count);
      bad_read_page[addr>>12] = 1;
      sgl_list_next = ((addr >> 12) + 1) << 12;
    end else begin
      addr = ((sgl_list_next + 63) & ~64'h3f) + 64 * urand(0, 2) + 8 * urand(0, 7);
      page_end = ((addr >> 12) + 1) << 12;
      if (page_end - addr > 128 && $urandom % 4 == 0) addr = page_end - 8 * urand(1, 12);
      sgl_list_next = addr + bytes;
    end
    for (longint unsigned beat = addr & ~64'h3f; beat < addr + bytes; beat += 64)
    list_beat_owner[beat] = alloc_slot;
    return addr;
  endfunction

  // Data Blocks, and Bit Buckets for reads, describing at least total bytes
  function automatic void sgl_make_items(longint unsigned total, bit read, sgl_shape_t shape);
    longint unsigned described;
    sgl_items.delete();
    described = 0;
    while (described < total) begin
      longint unsigned length;
      case (shape.style)
        0: length = 4 * urand(1, 4096);
        1: length = 4 * urand(1, 40);
        3: length = 4 * urand(1, 3);
        default: length = ($urandom % 2) ? 4 * urand(1, 64) : 4 * urand(1, 2048);
      endcase
      if (shape.zeros && $urandom % 8 == 0) begin
        sgl_items.push_back(data_item(
                            ($urandom % 2 && shape.buckets && read) ? SglBitBucket : SglDataBlock,
                            4 * longint'($urandom),
                            0
                            ));
        sgl_items[$].addr = sgl_data_alloc(0);
        note_shape("zero length");
      end
      if (shape.buckets && read && $urandom % 5 == 0) begin
        // A Bit Bucket address is never used, so it points nowhere
        sgl_items.push_back(data_item(
                            SglBitBucket, 64'hbb00_0000_0000_0001 + longint'($urandom), length));
        note_shape("bit bucket");
      end else begin
        sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(length), length));
      end
      described += length;
    end
    if (shape.extra && $urandom % 2 == 0) begin
      repeat (urand(
          1, 2
      )) begin
        longint unsigned length;
        length = 4 * urand(1, 300);
        sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(length), length));
      end
      note_shape("past the transfer");
    end
  endfunction

  // Transfer offset of every item
  function automatic longint unsigned item_pos(int index);
    longint unsigned pos;
    pos = 0;
    for (int i = 0; i < index; i++) pos += sgl_items[i].length;
    return pos;
  endfunction

  function automatic bit on_boundary(int slot, longint unsigned pos);
    for (int k = 1; k < expected[slot].size(); k++) begin
      if (pos == longint'(expected[slot][k].xfer_offset)) return 1;
    end
    return 0;
  endfunction

  // Pick the item a fault goes in front of, splitting an item where needed,
  // so that the fault sits at transfer offset fault_pos in the wanted region
  // and never on a task boundary
  function automatic bit pick_fault_item(int slot, int where, longint unsigned total, bit mid_line);
    longint unsigned low;
    longint unsigned high;
    longint unsigned pos;
    int n;
    int candidates[$];
    n = expected[slot].size();
    if (where == WhereFirst) begin
      fault_item = 0;
      fault_pos  = 0;
      return 1;
    end
    low  = 0;
    high = total - 1;
    if (where == WhereCreation) begin
      if (n < 2) return 0;
      high = expected[slot][n-1].xfer_offset - 1;
    end else if (where == WhereLast && n > 1) begin
      low = expected[slot][n-1].xfer_offset + 1;
    end
    if (mid_line) low = (low < 4) ? 4 : low;
    pos = 0;
    foreach (sgl_items[i]) begin
      if (pos >= low && pos <= high && !on_boundary(slot, pos) && (!mid_line || pos % 64 != 0))
        candidates.push_back(i);
      pos += sgl_items[i].length;
    end
    if (candidates.size() == 0 || $urandom % 2 == 0) begin
      // Split the item that holds a random dword offset of the region
      longint unsigned cut;
      int index;
      cut = (low + 3) & ~64'h3;
      if (cut > high) return 0;
      cut += 4 * (longint'($urandom) % ((high - cut) / 4 + 1));
      if (on_boundary(slot, cut) || (mid_line && cut % 64 == 0)) return 0;
      pos   = 0;
      index = -1;
      foreach (sgl_items[i]) begin
        if (index < 0 && cut > pos && cut < pos + sgl_items[i].length) index = i;
        if (index < 0) pos += sgl_items[i].length;
      end
      if (index < 0) return 0;
      begin
        sgl_item_t head;
        sgl_item_t tail;
        head = sgl_items[index];
        tail = sgl_items[index];
        head.length = cut - pos;
        tail.length = sgl_items[index].length - head.length;
        if (tail.sgl_type == SglDataBlock) tail.addr = head.addr + head.length;
        sgl_items[index] = head;
        sgl_items.insert(index + 1, tail);
        fault_item = index + 1;
      end
    end else begin
      fault_item = candidates[urand(0, candidates.size()-1)];
    end
    fault_pos = item_pos(fault_item);
    return 1;
  endfunction

  // Segment starts: random cuts of at most max_items items (0 for one
  // segment), and the cuts a fault needs
  function automatic void sgl_cut(int count, int max_items, int force_at, int last_from);
    int at;
    seg_start.delete();
    seg_start.push_back(0);
    at = 0;
    while (max_items != 0 && at + max_items < count) begin
      at += urand(1, max_items);
      if (at < count) seg_start.push_back(at);
    end
    if (force_at >= 0) begin
      int place;
      place = seg_start.size();
      for (int s = 0; s < seg_start.size(); s++) begin
        if (seg_start[s] > force_at && place == seg_start.size()) place = s;
      end
      // A fault at item 0 gets an empty first segment, so that the pointer
      // in front of it is a list descriptor and not SGL1
      seg_start.insert(place, force_at);
    end
    if (last_from >= 0) begin
      while (seg_start.size() > 1 && seg_start[$] > last_from) void'(seg_start.pop_back());
    end
  endfunction

  // Lay items out as SGL1 and segments
  function automatic void sgl_lay_out(int sgl1, bit final_last);
    plan.delete();
    plan_bad.delete();
    if (sgl1 != Sgl1List) begin
      plan_sgl1 = sgl_items[0];
      plan_segs = 0;
      return;
    end
    plan_segs = seg_start.size();
    for (int s = 0; s < plan_segs; s++) begin
      int last;
      last = (s + 1 < plan_segs) ? seg_start[s+1] : sgl_items.size();
      for (int i = seg_start[s]; i < last; i++) begin
        sgl_item_t item;
        item = sgl_items[i];
        item.seg = s;
        item.item = i;
        plan.push_back(item);
      end
      if (s + 1 < plan_segs) begin
        plan.push_back(pointer_item(
                       (s + 2 == plan_segs && final_last) ? SglLastSegment : SglSegment, s + 1, s));
      end
    end
    plan_sgl1 = pointer_item((plan_segs == 1 && final_last) ? SglLastSegment : SglSegment, 0, -1);
  endfunction

  function automatic int plan_index(int item);
    foreach (plan[i]) if (plan[i].item == item) return i;
    return -1;
  endfunction

  // Index in the plan of the pointer that leads to segment seg, -1 for SGL1
  function automatic int pointer_to(int seg);
    foreach (plan[i]) if (plan[i].target == seg) return i;
    return -1;
  endfunction

  function automatic int new_segment();
    return plan_segs++;
  endfunction

  // Put a fault in the plan in front of item fault_item
  function automatic void sgl_put_fault(int fault, bit read);
    int at;
    int seg;
    int pointer;
    sgl_item_t item;
    at = plan_index(fault_item);
    seg = plan[at].seg;
    item = data_item(SglDataBlock, sgl_data_alloc(64), 64);
    item.seg = seg;
    case (fault)
      FaultType: begin
        item.sgl_type = 4'(urand(4, 15));
        plan.insert(at, item);
      end
      FaultSubtype: begin
        item.subtype  = 4'(urand(1, 15));
        item.sgl_type = 4'(urand(0, 3));
        plan.insert(at, item);
      end
      FaultBucket: begin
        item.sgl_type = SglBitBucket;
        plan.insert(at, item);
      end
      FaultGranAddr: begin
        item.addr += 4'(urand(1, 3));
        plan.insert(at, item);
      end
      FaultGranLength: begin
        item.length = 64 + urand(1, 3);
        if (read && $urandom % 2) item.sgl_type = SglBitBucket;
        plan.insert(at, item);
      end
      FaultSegAlign, FaultSegLength, FaultSegZero: begin
        pointer = pointer_to(seg);
        if (fault == FaultSegAlign) plan[pointer].addr_skew = 4;
        if (fault != FaultSegAlign) begin
          plan[pointer].own_length = 1;
          plan[pointer].length = (fault == FaultSegZero) ? 0 :
              16 * urand(1, 4) + 8 * urand(0, 1) + urand(1, 7);
        end
      end
      FaultSegMiddle, FaultSegInLast: begin
        item = pointer_item(($urandom % 2) ? SglSegment : SglLastSegment, seg, seg);
        plan.insert(at, item);
      end
      FaultLoop: begin
        int loop;
        loop = new_segment();
        pointer = pointer_to(seg);
        // The loop is entered by a Segment, since a last segment may hold
        // no Segment descriptor
        if (pointer < 0) begin
          plan_sgl1.target   = loop;
          plan_sgl1.sgl_type = SglSegment;
        end else begin
          plan[pointer].target   = loop;
          plan[pointer].sgl_type = SglSegment;
        end
        item = data_item(SglDataBlock, sgl_data_alloc(0), 0);
        item.seg = loop;
        plan.push_back(item);
        plan.push_back(pointer_item(SglSegment, loop, loop));
      end
      FaultByteFree: begin
        sgl_item_t spread[$];
        int zeros;
        zeros = urand(2100, 2400);
        foreach (plan[i]) begin
          if (i == at) begin
            repeat (zeros) begin
              item = data_item(SglDataBlock, 4 * longint'($urandom), 0);
              item.seg = seg;
              spread.push_back(item);
            end
          end
          spread.push_back(plan[i]);
        end
        plan = spread;
      end
      FaultListAxi: plan_bad[seg] = 1;
      default: ;
    endcase
  endfunction

  function automatic sgl_desc_t item_desc(sgl_item_t item, longint unsigned seg_addr[int],
                                          int seg_count[int]);
    sgl_desc_t desc;
    desc = make_desc(item.sgl_type, item.addr, item.length);
    desc.subtype = item.subtype;
    if (item.target >= 0) begin
      desc.addr = seg_addr[item.target] + item.addr_skew;
      if (!item.own_length) desc.length = 32'(16 * seg_count[item.target]);
    end
    return desc;
  endfunction

  // Place the segments and write the list into host memory
  function automatic void sgl_write_plan(int slot);
    int seg_count[int];
    int seg_fill[int];
    longint unsigned seg_addr[int];
    sgl_desc_t sgl1;
    for (int s = 0; s < plan_segs; s++) begin
      seg_count[s] = 0;
      seg_fill[s]  = 0;
    end
    foreach (plan[i]) seg_count[plan[i].seg]++;
    for (int s = 0; s < plan_segs; s++)
    seg_addr[s] = sgl_list_alloc(seg_count[s], plan_bad.exists(s));
    foreach (plan[i]) begin
      int seg;
      seg = plan[i].seg;
      desc_wr(seg_addr[seg] + 16 * seg_fill[seg], item_desc(plan[i], seg_addr, seg_count));
      seg_fill[seg]++;
    end
    sgl1 = item_desc(plan_sgl1, seg_addr, seg_count);
    cmds[slot].c.prp1 = sgl1[63:0];
    cmds[slot].c.prp2 = sgl1[127:64];
  endfunction

  // Rules of one descriptor; in_list says it came from a segment
  function automatic status_t desc_fault(sgl_desc_t desc, bit no_bucket, bit in_list,
                                         longint unsigned seg_left, bit seg_last);
    if (desc.subtype != SglSubAddress || desc.sgl_type > SglLastSegment) return StsSglTypeInvalid;
    if (desc.sgl_type == SglBitBucket && no_bucket) return StsSglTypeInvalid;
    if (desc.sgl_type == SglDataBlock || desc.sgl_type == SglBitBucket) begin
      if (desc.length % 4 != 0) return StsSglGranularity;
      if (desc.sgl_type == SglDataBlock && desc.addr % 4 != 0) return StsSglGranularity;
      return StsSuccess;
    end
    if (desc.addr % 8 != 0 || desc.length == 0 || desc.length % 16 != 0)
      return StsInvalidSglSegment;
    if (in_list && (seg_left != 0 || seg_last)) return StsInvalidSglSegment;
    return StsSuccess;
  endfunction

  function automatic longint unsigned xfer_bytes(int slot);
    if (cmds[slot].c.kind == KindDealloc) return 16 * (longint'(cmds[slot].c.dsm_ranges) + 1);
    return longint'(cmds[slot].c.nlb + 1) * (cmds[slot].c.lba_fmt == LbaFmt4k ? 4096 : 512);
  endfunction

  // Walk of the list in host memory by the descriptor rules, without the
  // descriptor bounds: the extents of the transfer, and where and how the
  // walk fails. A list that takes more descriptors than any bound allows is
  // cut off there as a bound fault.
  function automatic void sgl_walk(int slot);
    sgl_desc_t desc;
    longint unsigned total;
    longint unsigned pos;
    longint unsigned next;
    longint unsigned seg_left;
    bit seg_last;
    bit in_list;
    bit no_bucket;
    int count;
    int cap;
    status_t fault;
    total = xfer_bytes(slot);
    cap = int'(total / 2) + 16 + int'(SglTaskDescBound) + 4;
    no_bucket = cmds[slot].c.kind != KindRead;
    cmds[slot].extents.delete();
    cmds[slot].walk_fails = 0;
    desc = {cmds[slot].c.prp2, cmds[slot].c.prp1};
    pos = 0;
    count = 0;
    next = 0;
    seg_left = 0;
    seg_last = 1;
    in_list = 0;
    forever begin
      fault = desc_fault(desc, no_bucket, in_list, seg_left, seg_last);
      if (fault != StsSuccess) begin
        walk_fail(slot, fault, pos, count);
        return;
      end
      if (desc.sgl_type == SglDataBlock || desc.sgl_type == SglBitBucket) begin
        if (desc.length != 0) begin
          sgl_extent_t extent;
          extent.start  = pos;
          extent.length = (desc.length < total - pos) ? desc.length : total - pos;
          extent.addr   = desc.addr;
          extent.bucket = desc.sgl_type == SglBitBucket;
          extent.count  = count;
          cmds[slot].extents.push_back(extent);
          pos += extent.length;
          if (pos == total) return;
        end
      end else begin
        next = desc.addr;
        seg_left = desc.length / 16;
        seg_last = desc.sgl_type == SglLastSegment;
        in_list = 1;
      end
      if (!in_list || seg_left == 0) begin
        walk_fail(slot, StsDataSglLength, pos, count);
        return;
      end
      count++;
      if (count > cap) begin
        walk_fail(slot, StsInvalidSglCount, pos, count);
        return;
      end
      if (bad_read_page.exists(next >> 12)) begin
        walk_fail(slot, StsDataTransferError, pos, count);
        return;
      end
      desc = desc_rd(next);
      next += 16;
      seg_left--;
    end
  endfunction

  function automatic void walk_fail(int slot, status_t status, longint unsigned pos, int count);
    cmds[slot].walk_fails = 1;
    cmds[slot].walk_status = status;
    cmds[slot].walk_fail_at = pos;
    cmds[slot].walk_fail_count = count;
  endfunction

  // Descriptor count of the extent that holds transfer byte x, -1 when the
  // walk failed before it
  function automatic int count_at(int slot, longint unsigned x);
    int low;
    int high;
    low  = 0;
    high = cmds[slot].extents.size() - 1;
    if (high < 0) return -1;
    while (low < high) begin
      int middle;
      middle = (low + high + 1) / 2;
      if (cmds[slot].extents[middle].start <= x) low = middle;
      else high = middle - 1;
    end
    if (cmds[slot].extents[low].start <= x &&
        x < cmds[slot].extents[low].start + cmds[slot].extents[low].length)
      return cmds[slot].extents[low].count;
    return -1;
  endfunction

  // AXI error on a data page of the task's own bytes
  function automatic bit data_page_error(int slot, longint unsigned first, longint unsigned last);
    foreach (cmds[slot].extents[i]) begin
      sgl_extent_t extent;
      longint unsigned low;
      longint unsigned high;
      extent = cmds[slot].extents[i];
      if (extent.bucket || extent.start >= last || extent.start + extent.length <= first) continue;
      low = extent.addr + ((first > extent.start) ? first - extent.start : 0);
      high = extent.addr + ((last < extent.start + extent.length) ? last - extent.start : extent.length);
      for (longint unsigned page = low >> 12; page <= (high - 1) >> 12; page++) begin
        if (cmds[slot].c.kind != KindRead && bad_read_page.exists(page)) return 1;
        if (cmds[slot].c.kind == KindRead && bad_write_page.exists(page)) return 1;
      end
    end
    return 0;
  endfunction

  // Outcome of both walks under one reading of two points the rules leave
  // open: whether a cursor at a descriptor's end moves on to the descriptor
  // holding the next byte (ahead), and whether the resolver counts a task's
  // first descriptor again (again). Lists whose results differ between the
  // readings are not used.
  function automatic string sgl_outcome(int slot, bit ahead, bit again, bit apply);
    int n;
    int created;
    int bound;
    status_t split;
    status_t dma[$];
    string text;
    longint unsigned total;
    n = expected[slot].size();
    total = xfer_bytes(slot);
    bound = int'(total / 2) + 16;
    created = 1;
    split = StsSuccess;
    for (int k = 1; k < n; k++) begin
      longint unsigned x;
      int count;
      x = expected[slot][k].xfer_offset;
      count = count_at(slot, ahead ? x : x - 1);
      if (count < 0) begin
        split = (cmds[slot].walk_fail_count > bound) ? StsInvalidSglCount : cmds[slot].walk_status;
        break;
      end
      if (count > bound) begin
        split = StsInvalidSglCount;
        break;
      end
      created++;
    end
    // The walk at task creation goes on to the transfer's last byte
    if (n > 1 && created == n) begin
      int count;
      count = count_at(slot, total - 1);
      if (count < 0) begin
        split = (cmds[slot].walk_fail_count > bound) ? StsInvalidSglCount : cmds[slot].walk_status;
      end else if (count > bound) begin
        split = StsInvalidSglCount;
      end
    end
    for (int j = 0; j < created; j++) begin
      longint unsigned first;
      longint unsigned last;
      int start;
      int count;
      int used;
      status_t status;
      first = expected[slot][j].xfer_offset;
      last  = (j + 1 < n) ? expected[slot][j+1].xfer_offset : total;
      start = (j == 0) ? 0 : count_at(slot, ahead ? first : first - 1) - int'(again);
      count = count_at(slot, last - 1);
      if (count < 0) begin
        used   = cmds[slot].walk_fail_count - start;
        status = (used > int'(SglTaskDescBound)) ? StsInvalidSglCount : cmds[slot].walk_status;
      end else begin
        used   = count - start;
        status = (used > int'(SglTaskDescBound)) ? StsInvalidSglCount : StsSuccess;
      end
      if (status == StsSuccess && data_page_error(slot, first, last)) status = StsDataTransferError;
      dma.push_back(status);
    end
    text = $sformatf("%0d %h", created, split);
    foreach (dma[j]) text = {text, $sformatf(" %h", dma[j])};
    if (apply) begin
      cmds[slot].split_status = split;
      foreach (dma[j]) expected[slot][j].sgl_status = dma[j];
      while (expected[slot].size() > created) void'(expected[slot].pop_back());
    end
    return text;
  endfunction

  // Expected splits and DMA statuses of an SGL command from its list. Returns 0
  // when the result depends on a reading the rules leave open.
  function automatic bit sgl_expect(int slot);
    string first;
    sgl_walk(slot);
    first = sgl_outcome(slot, 0, 0, 0);
    for (int reading = 1; reading < 4; reading++) begin
      if (sgl_outcome(slot, reading[0], reading[1], 0) != first) return 0;
    end
    void'(sgl_outcome(slot, 0, 0, 1));
    return 1;
  endfunction

  // Host bytes that an SGL read may write
  function automatic void sgl_allow_writes(int slot);
    foreach (cmds[slot].extents[i]) begin
      sgl_extent_t extent;
      extent = cmds[slot].extents[i];
      if (extent.bucket) continue;
      for (longint unsigned addr = extent.addr; addr < extent.addr + extent.length; addr++) begin
        longint unsigned beat;
        beat = addr & ~64'h3f;
        if (!sgl_writable.exists(beat)) sgl_writable[beat] = 0;
        sgl_writable[beat][addr&63] = 1'b1;
      end
    end
  endfunction

  // Host address of transfer byte x; 0 for a Bit Bucket byte
  function automatic bit xfer_addr(int slot, longint unsigned x, output longint unsigned addr);
    int low;
    int high;
    if (!cmds[slot].c.sgl) begin
      addr = host_addr(slot, int'(x));
      return 1;
    end
    low  = 0;
    high = cmds[slot].extents.size() - 1;
    while (low < high) begin
      int middle;
      middle = (low + high + 1) / 2;
      if (cmds[slot].extents[middle].start <= x) low = middle;
      else high = middle - 1;
    end
    addr = cmds[slot].extents[low].addr + x - cmds[slot].extents[low].start;
    return !cmds[slot].extents[low].bucket;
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
  // Buffers allocated and not yet named by a task. A task claims its buffer
  // at task_new, and the rest belong to range-list moves until the DMA unit
  // returns them.
  bit unclaimed_buf[Cfg.NumBufs];
  int list_bufs_returned = 0;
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
            if (buf_owned[task_new.buf_id] || !unclaimed_buf[task_new.buf_id]) begin
              $error("buffer %0d of a task held or never allocated", task_new.buf_id);
              errors++;
            end
            unclaimed_buf[task_new.buf_id] = 0;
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
    seq_buf_ref_valid <= 1'b0;
    if (rst_n && release_q.size() != 0 && ($urandom % 2 == 0 || !backpressure)) begin
      ref_step_t step;
      step = release_q.pop_front();
      if (step.t.has_buf) begin
        seq_buf_ref_valid <= 1'b1;
        seq_buf_ref.buf_id <= step.t.buf_id;
        seq_buf_ref.op <= step.op;
        if (step.last) buf_owned[step.t.buf_id] = 0;
      end
      if (step.last) tag_busy[step.t.tag] <= 1'b0;
    end
  end

  // Buffer allocations, and the DMA unit's returns of range-list buffers
  always @(posedge clk) begin
    if (rst_n && buf_alloc_valid && buf_alloc_ready) begin
      if (buf_owned[buf_alloc_id] || unclaimed_buf[buf_alloc_id]) begin
        $error("buffer %0d allocated while still held", buf_alloc_id);
        errors++;
      end
      unclaimed_buf[buf_alloc_id] = 1;
    end
    if (rst_n && dma_buf_ref_valid && dma_buf_ref_ready) begin
      if (!unclaimed_buf[dma_buf_ref.buf_id] || buf_owned[dma_buf_ref.buf_id] ||
          dma_buf_ref.op != BufRelease) begin
        $error("buffer %0d returned by the DMA unit, which does not hold it", dma_buf_ref.buf_id);
        errors++;
      end
      unclaimed_buf[dma_buf_ref.buf_id] = 0;
      list_bufs_returned++;
    end
  end

  // A DSM over SGL splits only after every read of its list and its ranges
  // has returned
  function automatic void check_dsm_reads(int slot);
    foreach (rd_q[i]) begin
      longint unsigned beat;
      beat = rd_q[i].addr & ~64'h3f;
      if (!sgl_read_id(rd_q[i].id)) continue;
      if ((list_beat_owner.exists(
              beat
          ) && list_beat_owner[beat] == slot) || (data_beat_owner.exists(
              beat
          ) && data_beat_owner[beat] == slot)) begin
        $error("slot %0d: DSM split with a read at %h still out", slot, rd_q[i].addr);
        errors++;
      end
    end
  endfunction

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
          if ((cmds[slot].split_status == StsSuccess || cmds[slot].c.sgl) &&
              expected[slot].size() != 0) begin
            $error("slot %0d split with %0d expected tasks missing", slot, expected[slot].size());
            errors++;
          end
          if (cmds[slot].c.sgl && cmds[slot].c.kind == KindDealloc) begin
            check_dsm_reads(slot);
          end else if (cmds[slot].c.sgl) begin
            // Only a command of several chunks has a walk at task creation
            if (cmds[slot].planned > 1) check_list_reads(slot, 1, "split");
            if (cmds[slot].responses == cmds[slot].task_count && dma_kind(cmds[slot].c.kind))
              check_list_reads(slot, 0, "command end");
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
    seq_buf_ref = '0;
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

  // DMA requester: one request per task, issued as tasks arrive, or prepared
  // and held for a test to release in an order of its own
  bit zero_host_reads = 0;
  bit hold_requests = 0;
  task_new_t held_q[$];
  bit force_zero_host = 0;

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
        p.op = (force_zero_host || (zero_host_reads && $urandom % 2 == 0)) ? DmaZeroHost : DmaToHost;
      end else begin
        p.op = DmaToBuffer;
      end
      by_tag[t.tag] = p;
      if (hold_requests) held_q.push_back(t);
      else send_request(t);
      requesting = 0;
    end
  end

  // Back-to-back requests keep valid high, because an NBA that drops it at
  // the end of one call and one that raises it at the start of the next can
  // be applied in either order.
  task automatic send_request(task_new_t t, bit more = 0);
    dma_req.tag <= t.tag;
    dma_req.op <= by_tag[t.tag].op;
    dma_req.buf_id <= t.buf_id;
    dma_req_valid <= 1'b1;
    dma_outstanding++;
    forever begin
      @(negedge clk);
      if (dma_req_ready) break;
    end
    @(posedge clk);
    if (!more) dma_req_valid <= 1'b0;
  endtask

  // Task starts of PRP data moves: a write task starts with its first W beat
  // and a read task with its first read address. A task is counted from the
  // cycle its resolved pieces join the namespace queues, which the testbench
  // sees inside the unit, because requests are resolved in arrival order and
  // PRP list reads of earlier requests may hold it there, or from the start of
  // the namespace's previous task of the same direction if that is later. Every
  // start of another namespace's task is charged to the waiting tasks of the
  // same direction. A task may see one start of every other namespace plus three
  // more: a sector-sized task wholly in the W FIFO, the task in the engine and
  // the task chosen to follow it.
  localparam int unsigned StartsOnTheWay = 3;
  bit track_starts = 0;
  int start_tag[longint unsigned];
  int wait_ns[int];
  bit wait_write[int];
  longint wait_since[int];
  longint queued_at[int];
  longint requested_at[int];
  int wait_others[Tags][Ns];
  int start_ahead[int];
  longint start_wait[int];
  longint start_from_request[int];
  int starts_seen = 0;
  int most_extra = -1;

  // Handshakes are sampled on the falling edge, ahead of the edge that takes them
  always @(negedge clk) begin
    if (rst_n && track_starts && dma_req_valid && dma_req_ready)
      requested_at[int'(dma_req.tag)] = cycle;
  end

  logic queue_push;
  tag_t queue_push_tag;
  assign queue_push = u_dut.u_queue.push_valid && u_dut.u_queue.push_ready &&
      !u_dut.u_queue.push_desc.admin;
  assign queue_push_tag = u_dut.u_queue.push_desc.tag;

  always @(negedge clk) begin
    if (rst_n && track_starts && queue_push && by_tag.exists(queue_push_tag)) begin
      pending_t p;
      int tag;
      tag = int'(queue_push_tag);
      p = by_tag[tag];
      start_tag[host_addr(p.slot, p.e.xfer_offset)] = tag;
      wait_ns[tag] = int'(cmds[p.slot].c.ns);
      wait_write[tag] = p.op != DmaToBuffer;
      wait_since[tag] = cycle;
      queued_at[tag] = cycle;
      for (int ns = 0; ns < int'(Ns); ns++) wait_others[tag][ns] = 0;
    end
  end

  function automatic void note_start(longint unsigned addr, longint when, bit write);
    int tag;
    int total;
    int spread;
    if (!track_starts || !start_tag.exists(addr)) return;
    tag = start_tag[addr];
    start_tag.delete(addr);
    if (!wait_ns.exists(tag)) return;
    if (wait_write[tag] != write) begin
      $error("task of tag %0d started in the wrong direction", tag);
      errors++;
    end
    foreach (wait_ns[other]) begin
      if (other != tag && wait_write[other] == write && wait_ns[other] != wait_ns[tag] &&
          wait_since[other] < when)
        wait_others[other][wait_ns[tag]]++;
    end
    total  = 0;
    spread = 0;
    for (int ns = 0; ns < int'(Ns); ns++) begin
      total += wait_others[tag][ns];
      if (wait_others[tag][ns] != 0) spread++;
    end
    start_ahead[tag] = total;
    start_wait[tag]  = when - queued_at[tag];
    if (requested_at.exists(tag)) start_from_request[tag] = when - requested_at[tag];
    starts_seen++;
    if (total - spread > most_extra) most_extra = total - spread;
    if (total - spread > int'(StartsOnTheWay)) begin
      $error("namespace %0d %s task (tag %0d) started after %0d tasks of %0d other namespaces",
             wait_ns[tag], write ? "write" : "read", tag, total, spread);
      errors++;
    end
    next_of_namespace(tag, when);
    wait_ns.delete(tag);
    wait_write.delete(tag);
    wait_since.delete(tag);
  endfunction

  // The namespace's next task of the same direction is now at the head of its
  // queue, and its count starts afresh
  function automatic void next_of_namespace(int tag, longint when);
    int next;
    next = -1;
    foreach (wait_ns[other]) begin
      if (other != tag && wait_ns[other] == wait_ns[tag] && wait_write[other] == wait_write[tag] &&
          (next < 0 || wait_since[other] < wait_since[next]))
        next = other;
    end
    if (next < 0) return;
    if (wait_since[next] < when) wait_since[next] = when;
    for (int ns = 0; ns < int'(Ns); ns++) wait_others[next][ns] = 0;
  endfunction

  function automatic void note_write_start(longint unsigned addr, longint when);
    note_start(addr, when, 1);
  endfunction

  function automatic void note_read_start(longint unsigned addr, longint when);
    note_start(addr, when, 0);
  endfunction

  // A task answered without a start (an error) leaves the books
  function automatic void starts_drop(int tag);
    longint unsigned addrs[$];
    wait_ns.delete(tag);
    wait_write.delete(tag);
    wait_since.delete(tag);
    foreach (start_tag[addr]) if (start_tag[addr] == tag) addrs.push_back(addr);
    foreach (addrs[i]) start_tag.delete(addrs[i]);
  endfunction

  function automatic void starts_clear();
    start_tag.delete();
    wait_ns.delete();
    wait_write.delete();
    wait_since.delete();
  endfunction

  // Response checker
  task_new_t check_q[$];
  status_t check_status[$];

  always @(posedge clk) begin
    if (rst_n && dma_rsp_valid && dma_rsp_ready) begin
      int slot;
      check_q.push_back(by_tag[dma_rsp.tag].t);
      check_status.push_back(dma_rsp.status);
      slot = by_tag[dma_rsp.tag].slot;
      cmds[slot].responses++;
      if (cmds[slot].c.sgl && cmds[slot].done && cmds[slot].responses == cmds[slot].task_count)
        check_list_reads(slot, 0, "last DMA response");
    end
  end

  function automatic bit dma_kind(task_kind_e kind);
    return kind == KindRead || kind == KindWrite;
  endfunction

  // A command ends only after every list read issued for it has returned
  function automatic void check_list_reads(int slot, bit walker_only, string name);
    foreach (rd_q[i]) begin
      longint unsigned beat;
      beat = rd_q[i].addr & ~64'h3f;
      if (!list_read_id(rd_q[i].id)) continue;
      if (walker_only && rd_q[i].id >= int'(SglListFirstId)) continue;
      if (list_beat_owner.exists(beat) && list_beat_owner[beat] == slot) begin
        $error("slot %0d: %s with a list read at %h still out", slot, name, rd_q[i].addr);
        errors++;
      end
    end
  endfunction

  // Host address and write data held until taken
  bit ar_waiting = 0;
  bit aw_waiting = 0;
  bit w_waiting = 0;
  haxi_ar_t ar_held;
  haxi_aw_t aw_held;
  haxi_w_t w_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 0;
      aw_waiting <= 0;
      w_waiting  <= 0;
    end else begin
      if (ar_waiting && (!host_ar_valid || host_ar != ar_held)) begin
        $error("host AR (ID %0d at %h) withdrawn or changed to ID %0d at %h before it was taken",
               ar_held.id, ar_held.addr, host_ar.id, host_ar.addr);
        errors++;
      end
      if (aw_waiting && (!host_aw_valid || host_aw != aw_held)) begin
        $error("host AW (ID %0d at %h) withdrawn or changed to ID %0d at %h before it was taken",
               aw_held.id, aw_held.addr, host_aw.id, host_aw.addr);
        errors++;
      end
      if (w_waiting && (!host_w_valid || host_w != w_held)) begin
        $error("host W withdrawn or changed before it was taken");
        errors++;
      end
      ar_waiting <= host_ar_valid && !host_ar_ready;
      aw_waiting <= host_aw_valid && !host_aw_ready;
      w_waiting <= host_w_valid && !host_w_ready;
      ar_held <= host_ar;
      aw_held <= host_aw;
      w_held <= host_w;
    end
  end

  // Outstanding SGL reads and writes keep dma_idle low
  int idle_errors = 0;

  always @(posedge clk) begin
    if (rst_n && dma_idle) begin
      bit busy;
      busy = 0;
      foreach (rd_q[i]) if (sgl_read_id(rd_q[i].id)) busy = 1;
      foreach (aw_q[i]) if (sgl_write_id(aw_q[i].id)) busy = 1;
      foreach (b_q[i]) if (sgl_write_id(b_q[i].id)) busy = 1;
      if (busy) begin
        idle_errors++;
        errors++;
        if (idle_errors <= 5) $error("dma_idle high with an SGL host access outstanding");
      end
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
      starts_drop(int'(t.tag));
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
          longint unsigned addr;
          x = p.e.xfer_offset + (line - first_sector * 8) * 64 + b;
          if (!xfer_addr(p.slot, x, addr)) continue;
          want = (p.op == DmaZeroHost) ? 8'h00 : mem_rd(addr);
          if (p.op == DmaZeroHost) begin
            if (mem_rd(addr) != 8'h00) mismatches++;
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
      foreach (unclaimed_buf[b]) if (unclaimed_buf[b]) all = 0;
      if (all && dma_wait_q.size() == 0 && dma_outstanding == 0 && check_q.size() == 0) break;
      @(posedge clk);
      waited++;
      if (waited > budget) begin
        foreach (cmds[slot]) if (!cmds[slot].done) $display("slot %0d not split", slot);
        foreach (unclaimed_buf[b])
        if (unclaimed_buf[b]) $display("buffer %0d allocated and not returned", b);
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
  // Share of random commands that use an SGL, in a build with SGL on
  int sgl_pct = 0;

  task automatic random_prp_cmd(task_kind_e kind, int ns);
    int slot;
    bit fmt4k;
    int nlb0;
    int offset1;
    int list_offset;
    int chain_every;
    int shape;
    if (Sgl != 0 && sgl_pct != 0 && urand(1, 100) <= sgl_pct) begin
      random_sgl_cmd(kind, ns);
      return;
    end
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

  task automatic writes_beside_dsm(int dsm_slot, int budget, string held = "a DSM range list");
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
      $error("writes of other namespaces wait behind %s", held);
      errors++;
    end
    if (cmds[dsm_slot].done) begin
      $error("the command held by %s finished early, so the test shows nothing", held);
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

  // Namespace 0 has a long queue of tasks of one kind when namespace 1 asks
  // for one. The requests are held until every task is prepared and then sent
  // back to back, namespace 0's first. The testbench's configuration has 32
  // buffers and keeps one for admin moves, so namespace 0 gets 30 tasks.
  localparam int unsigned TaskCycles = 75;

  task automatic test_ns_isolation(dma_op_e op);
    int flood_slot;
    int lone_slot;
    int flood_tasks;
    int lone_tag;
    int budget;
    int allowed;
    task_new_t lone[$];
    task_kind_e kind;
    flood_tasks = Cfg.NumBufs - 2;
    backpressure = 0;
    host_min_latency = 40;
    host_max_latency = 40;
    if (op == DmaToBuffer) ar_every = 32;
    force_zero_host = op == DmaZeroHost;
    kind = (op == DmaToBuffer) ? KindWrite : KindRead;
    track_starts = 1;
    hold_requests = 1;
    add_cmd(kind, 0, 1, 1000, flood_tasks - 1, 4 * urand(0, 1023), 0, 0, flood_slot);
    cmd_q.push_back(cmds[flood_slot].c);
    add_cmd(kind, 1, 1, 2000, 0, 4 * urand(1, 1023), 0, 0, lone_slot);
    cmd_q.push_back(cmds[lone_slot].c);

    budget = 100000;
    while (held_q.size() != flood_tasks + 1 || requesting) begin
      @(posedge clk);
      budget--;
      if (budget == 0) $fatal(1, "%0d of %0d tasks prepared", held_q.size(), flood_tasks + 1);
    end
    hold_requests = 0;
    foreach (held_q[i]) begin
      if (held_q[i].ns == 0) send_request(held_q[i], 1);
      else lone.push_back(held_q[i]);
    end
    held_q.delete();
    lone_tag = int'(lone[0].tag);
    send_request(lone[0]);
    wait_done(200000);
    check_guards();

    // One task of namespace 0 in its turn, plus the ones on their way
    allowed = 1 + int'(StartsOnTheWay);
    if (!start_ahead.exists(lone_tag)) begin
      $error("namespace 1's task never started");
      errors++;
    end else begin
      $display(
          "%s: namespace 1's task started after %0d of namespace 0's %0d tasks, %0d cycles after it was queued and %0d after its request",
          op.name(), start_ahead[lone_tag], flood_tasks, start_wait[lone_tag],
          start_from_request[lone_tag]);
      if (start_ahead[lone_tag] > allowed) begin
        $error("namespace 1 waited for %0d tasks of namespace 0, at most %0d allowed",
               start_ahead[lone_tag], allowed);
        errors++;
      end
      if (op != DmaToBuffer && start_wait[lone_tag] > allowed * int'(TaskCycles) + 40) begin
        $error("namespace 1 waited %0d cycles, at most %0d allowed", start_wait[lone_tag],
               allowed * int'(TaskCycles) + 40);
        errors++;
      end
    end
    if (starts_seen != flood_tasks + 1) begin
      $error("%0d task starts seen, expected %0d", starts_seen, flood_tasks + 1);
      errors++;
    end
    force_zero_host = 0;
    ar_every = 0;
  endtask

  // Random PRP traffic of six namespaces: two with many large commands, four
  // with a few small ones, reads with data and zeros mixed with writes. Every
  // byte is checked and every task's start against the round robin.
  task automatic test_ns_mixed();
    int slot;
    track_starts = 1;
    zero_host_reads = 1;
    for (int round = 0; round < 8; round++) begin
      for (int busy = 0; busy < 2; busy++) begin
        for (int i = 0; i < 2; i++) begin
          add_cmd(($urandom % 2) ? KindWrite : KindRead, busy, 1, urand(0, 50000), urand(15, 31),
                  ($urandom % 2) ? 0 : 4 * urand(1, 1023), 0, 0, slot);
          cmd_q.push_back(cmds[slot].c);
        end
      end
      for (int light = 2; light < 6; light++) begin
        random_prp_cmd(($urandom % 2) ? KindWrite : KindRead, light);
      end
      wait_done(400000);
    end
    check_guards();
    zero_host_reads = 0;
    $display("ns_mixed: %0d task starts, at most %0d beyond one per other namespace", starts_seen,
             most_extra);
    if (starts_seen == 0) begin
      $error("no task start seen");
      errors++;
    end
  endtask

  // Lines of a stream until every command is done: buffer lines written by
  // the host read engines, or host write beats
  longint stream_lines;
  longint stream_first;
  longint stream_last;

  task automatic measure_stream(bit host_writes, int timeout);
    stream_lines = 0;
    stream_first = -1;
    stream_last  = 0;
    fork
      begin
        forever begin
          @(posedge clk);
          if (host_writes ? host_w_valid && host_w_ready :
              wr_valid[CbWrHost] && wr_ready[CbWrHost]) begin
            if (stream_first < 0) stream_first = cycle;
            stream_last = cycle;
            stream_lines++;
          end
        end
      end
      wait_done(timeout);
    join_any
    disable fork;
  endtask

  // Long host read stream without back-pressure
  task automatic test_throughput();
    int  slot;
    real rate;
    backpressure = 0;
    check_data = 0;
    host_min_latency = 40;
    host_max_latency = 40;
    for (int i = 0; i < 48; i++) begin
      add_cmd(KindWrite, i % 4, 1, 64 * i, 7, 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    measure_stream(0, 200000);
    rate = 64.0 * stream_lines / real'(stream_last - stream_first + 1);
    $display("throughput: %0d lines in %0d cycles, %0.1f bytes per cycle", stream_lines,
             stream_last - stream_first + 1, rate);
    if (rate < 60.0) begin
      $error("host read stream below 64 bytes per cycle: %0.1f", rate);
      errors++;
    end

    // Host write stream of the same size
    for (int i = 0; i < 48; i++) begin
      add_cmd(KindRead, i % 4, 1, 64 * i, 7, 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    measure_stream(1, 200000);
    rate = 64.0 * stream_lines / real'(stream_last - stream_first + 1);
    $display("host write stream: %0d beats in %0d cycles, %0.1f bytes per cycle", stream_lines,
             stream_last - stream_first + 1, rate);
    if (rate < 60.2) begin
      $error("host write stream below 60.2 bytes per cycle: %0.1f", rate);
      errors++;
    end
  endtask

  // Testbench state of everything the design forgets in a reset
  task automatic clear_models();
    cmd_q.delete();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    w_cycle_q.delete();
    b_q.delete();
    starts_clear();
    w_count = 0;
    release_q.delete();
    dma_wait_q.delete();
    check_q.delete();
    check_status.delete();
    by_tag.delete();
    dma_outstanding = 0;
    foreach (tag_busy[t]) tag_busy[t] = 0;
    foreach (buf_owned[b]) buf_owned[b] = 0;
    foreach (unclaimed_buf[b]) unclaimed_buf[b] = 0;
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

  // ---------------------------------------------------------------------------
  // SGL commands
  // ---------------------------------------------------------------------------
  function automatic status_t fault_status(int fault);
    case (fault)
      FaultType, FaultSubtype, FaultBucket: return StsSglTypeInvalid;
      FaultGranAddr, FaultGranLength: return StsSglGranularity;
      FaultSegAlign, FaultSegLength, FaultSegZero, FaultSegMiddle, FaultSegInLast:
      return StsInvalidSglSegment;
      FaultShort: return StsDataSglLength;
      FaultLoop, FaultByteFree: return StsInvalidSglCount;
      default: return StsDataTransferError;
    endcase
  endfunction

  // The walk must find exactly the blocks the builder laid out
  function automatic void check_walk_extents(int slot);
    longint unsigned pos;
    longint unsigned total;
    int next;
    total = xfer_bytes(slot);
    pos   = 0;
    next  = 0;
    foreach (sgl_items[i]) begin
      sgl_extent_t extent;
      if (pos >= total) break;
      if (sgl_items[i].length == 0) continue;
      if (next >= cmds[slot].extents.size()) $fatal(1, "slot %0d: walk ended early", slot);
      extent = cmds[slot].extents[next];
      if (extent.start != pos || (extent.bucket != (sgl_items[i].sgl_type == SglBitBucket)) ||
          (!extent.bucket && extent.addr != sgl_items[i].addr))
        $fatal(1, "slot %0d: walk and builder disagree at transfer offset %0d", slot, pos);
      pos += sgl_items[i].length;
      next++;
    end
  endfunction

  // Build a list for the command from the shape. Returns 0 when the fault
  // could not be placed where the shape asks, or its result is left open by
  // the rules.
  function automatic bit sgl_try_build(int slot, sgl_shape_t shape, bit mid_line);
    longint unsigned total;
    int tasks;
    int force_at;
    int last_from;
    bit read;
    bit final_last;
    total = xfer_bytes(slot);
    tasks = expected[slot].size();
    read = cmds[slot].c.kind == KindRead;
    alloc_slot = slot;
    final_last = shape.final_last;
    if (shape.fault != FaultNone) shape.sgl1 = Sgl1List;
    // A segment that answers with an error must fit in its page
    if (shape.fault == FaultListAxi && (shape.max_items == 0 || shape.max_items > 40))
      shape.max_items = 8;
    if (shape.sgl1 != Sgl1List) begin
      longint unsigned length;
      length = total + (shape.extra ? 4 * urand(0, 300) : 0);
      sgl_items.delete();
      if (shape.sgl1 == Sgl1Bucket && read) begin
        sgl_items.push_back(data_item(SglBitBucket, 64'hbb00_0000_0000_0003, length));
        note_shape("SGL1 Bit Bucket");
      end else begin
        sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(length), length));
        note_shape("SGL1 Data Block");
      end
      sgl_lay_out(Sgl1Data, 1);
    end else begin
      sgl_make_items(total, read, shape);
      force_at  = -1;
      last_from = -1;
      if (shape.fault != FaultNone) begin
        if (!pick_fault_item(slot, shape.where, total, mid_line)) return 0;
        case (shape.fault)
          FaultShort: begin
            while (sgl_items.size() > fault_item) void'(sgl_items.pop_back());
            if (sgl_items.size() == 0)
              sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(0), 0));
          end
          FaultDataAxi: begin
            // The block moves to a page of its own that answers with an error
            if (sgl_items[fault_item].sgl_type != SglDataBlock || sgl_items[fault_item].length == 0)
              return 0;
            if (sgl_items[fault_item].length > 2048) begin
              sgl_item_t tail;
              tail = sgl_items[fault_item];
              tail.length -= 2048;
              tail.addr += 2048;
              sgl_items[fault_item].length = 2048;
              sgl_items.insert(fault_item + 1, tail);
            end
            sgl_items[fault_item].addr = sgl_data_alloc_page(sgl_items[fault_item].length);
            if (read) bad_write_page[sgl_items[fault_item].addr>>12] = 1;
            else bad_read_page[sgl_items[fault_item].addr>>12] = 1;
          end
          FaultSegAlign, FaultSegLength, FaultSegZero: force_at = fault_item;
          FaultLoop, FaultListAxi: if (fault_item != 0) force_at = fault_item;
          FaultSegInLast: begin
            last_from  = fault_item;
            final_last = 1;
          end
          default: ;
        endcase
      end
      sgl_cut(sgl_items.size(), shape.max_items, force_at, last_from);
      sgl_lay_out(Sgl1List, final_last);
      if (plan_segs > 1) note_shape("segment chain");
      if (!final_last) note_shape("list ends in a Segment");
      if (shape.fault != FaultNone && shape.fault != FaultShort && shape.fault != FaultDataAxi)
        sgl_put_fault(shape.fault, read);
    end
    sgl_write_plan(slot);
    if (!sgl_expect(slot)) return 0;

    // The intent of the builder against the walk
    if (shape.fault == FaultNone) begin
      if (cmds[slot].walk_fails || cmds[slot].split_status != StsSuccess)
        $fatal(1, "slot %0d: the walk fails a list built without a fault", slot);
      check_walk_extents(slot);
      return 1;
    end
    if (shape.fault != FaultByteFree && shape.fault != FaultDataAxi) begin
      if (!cmds[slot].walk_fails || cmds[slot].walk_status != fault_status(
              shape.fault
          ) || cmds[slot].walk_fail_at != fault_pos)
        $fatal(
            1,
            "slot %0d: fault %0d built at %0d, the walk fails with %h at %0d",
            slot,
            shape.fault,
            fault_pos,
            cmds[slot].walk_status,
            cmds[slot].walk_fail_at
        );
    end
    if (shape.fault == FaultByteFree || shape.fault == FaultDataAxi) begin
      bit found;
      found = cmds[slot].split_status == fault_status(shape.fault);
      for (int j = 0; j < expected[slot].size(); j++) begin
        if (expected[slot][j].sgl_status == fault_status(shape.fault)) found = 1;
      end
      return found;
    end
    case (shape.where)
      WhereCreation: begin
        if (expected[slot].size() == tasks) return 0;
        if (cmds[slot].split_status != fault_status(shape.fault)) return 0;
      end
      WhereLast: begin
        if (expected[slot].size() != tasks) return 0;
        if (cmds[slot].split_status != ((tasks > 1) ? fault_status(shape.fault) : StsSuccess))
          return 0;
        if (expected[slot][tasks-1].sgl_status != fault_status(shape.fault)) return 0;
        for (int j = 0; j < tasks - 1; j++)
        if (expected[slot][j].sgl_status != StsSuccess) return 0;
      end
      default: ;
    endcase
    return 1;
  endfunction

  // Command record of an SGL Read or Write, with its tasks
  task automatic sgl_record(task_kind_e kind, int ns, bit fmt4k, longint unsigned slba, int nlb0,
                            int slot);
    cmd_rec_t r;
    int xfer;
    r.c = '0;
    r.c.slot = slot_t'(slot);
    r.c.kind = kind;
    r.c.ns = ns_t'(ns);
    r.c.lba_fmt = fmt4k ? LbaFmt4k : LbaFmt512;
    r.c.slba = slba;
    r.c.nlb = 16'(nlb0);
    r.c.sgl = 1'b1;
    r.bad_entry = -1;
    r.bad_list = 0;
    r.split_status = StsSuccess;
    r.task_count = 0;
    r.done = 0;
    r.responses = 0;
    cmds[slot] = r;
    expected[slot] = {};
    xfer = 0;
    split_range(slot, slba, nlb0 + 1, fmt4k, kind, xfer);
    cmds[slot].planned = expected[slot].size();
  endtask

  // Lists are built by one process, so that the builder is compiled once and
  // not again at every call site
  typedef struct {
    bit directed;
    task_kind_e kind;
    int ns;
    bit fmt4k;
    longint unsigned slba;
    int nlb0;
    sgl_shape_t shape;
    bit mid_line;
    int sgl1;
    bit final_last;
  } build_req_t;

  build_req_t build_req;
  bit build_busy = 0;
  int build_slot;

  always begin
    wait (build_busy);
    build_slot = next_slot++;
    sgl_record(build_req.kind, build_req.ns, build_req.fmt4k, build_req.slba, build_req.nlb0,
               build_slot);
    if (build_req.directed) begin
      alloc_slot = build_slot;
      sgl_lay_out(build_req.sgl1, build_req.final_last);
      sgl_write_plan(build_slot);
      if (!sgl_expect(build_slot))
        $fatal(1, "slot %0d: directed list with an open result", build_slot);
    end else begin
      for (
          int attempt = 0;
          !sgl_try_build(build_slot, build_req.shape, build_req.mid_line);
          attempt++
      ) begin
        if (attempt == 100)
          $fatal(1, "no list of fault %0d found for slot %0d", build_req.shape.fault, build_slot);
        sgl_record(build_req.kind, build_req.ns, build_req.fmt4k, build_req.slba, build_req.nlb0,
                   build_slot);
      end
      if (trace) show_sgl_cmd(build_slot, build_req.shape.fault);
    end
    if (build_req.kind == KindRead) sgl_allow_writes(build_slot);
    cmd_q.push_back(cmds[build_slot].c);
    build_busy = 0;
  end

  task automatic add_sgl_cmd(task_kind_e kind, int ns, bit fmt4k, longint unsigned slba, int nlb0,
                             sgl_shape_t shape, output int slot, input bit mid_line = 0);
    build_req.directed = 0;
    build_req.kind = kind;
    build_req.ns = ns;
    build_req.fmt4k = fmt4k;
    build_req.slba = slba;
    build_req.nlb0 = nlb0;
    build_req.shape = shape;
    build_req.mid_line = mid_line;
    build_busy = 1;
    wait (!build_busy);
    slot = build_slot;
  endtask

  // A command whose list is given in sgl_items and seg_start
  task automatic add_sgl_items(task_kind_e kind, int ns, bit fmt4k, longint unsigned slba, int nlb0,
                               int sgl1, bit final_last, output int slot);
    build_req.directed = 1;
    build_req.kind = kind;
    build_req.ns = ns;
    build_req.fmt4k = fmt4k;
    build_req.slba = slba;
    build_req.nlb0 = nlb0;
    build_req.sgl1 = sgl1;
    build_req.final_last = final_last;
    build_busy = 1;
    wait (!build_busy);
    slot = build_slot;
  endtask

  function automatic void show_sgl_cmd(int slot, int fault);
    string text;
    text = "";
    for (int j = 0; j < expected[slot].size(); j++)
    text = {text, $sformatf(" %h", expected[slot][j].sgl_status)};
    $display("slot %0d %s ns %0d %0d bytes fault %0d at %0d: %0d extents, split %h, tasks%s", slot,
             cmds[slot].c.kind == KindRead ? "read" : "write", cmds[slot].c.ns, xfer_bytes(slot),
             fault, fault_pos, cmds[slot].extents.size(), cmds[slot].split_status, text);
  endfunction

  function automatic void push_block(longint unsigned length);
    sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(length), length));
  endfunction

  function automatic void push_bucket(longint unsigned length);
    sgl_items.push_back(data_item(SglBitBucket, 64'hbb00_0000_0000_0007, length));
  endfunction

  function automatic void one_segment();
    seg_start.delete();
    seg_start.push_back(0);
  endfunction

  // List shapes of the shape tests
  function automatic sgl_shape_t named_shape(int index, bit read);
    sgl_shape_t shape;
    shape.sgl1 = Sgl1List;
    shape.style = urand(0, 2);
    shape.max_items = urand(1, 6);
    shape.final_last = 1;
    shape.buckets = read;
    shape.zeros = $urandom % 2;
    shape.extra = $urandom % 2;
    shape.fault = FaultNone;
    shape.where = WhereAny;
    case (index)
      0: shape.sgl1 = Sgl1Data;
      1: shape.sgl1 = read ? Sgl1Bucket : Sgl1Data;
      2: begin
        shape.max_items = 0;
        shape.style = 0;
      end
      3: shape.style = 2;
      4: shape.final_last = 0;
      5: begin
        shape.style = 1;
        shape.zeros = 1;
        shape.max_items = urand(1, 8);
      end
      6: begin
        shape.max_items  = 0;
        shape.final_last = 0;
      end
      default: begin
        shape.style = 1;
        shape.max_items = 0;
      end
    endcase
    return shape;
  endfunction

  localparam int Shapes = 8;

  task automatic random_sgl_cmd(task_kind_e kind, int ns, int fault = FaultNone,
                                int where = WhereAny);
    int slot;
    bit fmt4k;
    int nlb0;
    sgl_shape_t shape;
    shape = named_shape(urand(0, Shapes - 1), kind == KindRead);
    fmt4k = $urandom % 2;
    nlb0  = fmt4k ? urand(0, 15) : urand(0, 127);
    if (shape.style == 1) nlb0 = fmt4k ? urand(0, 3) : urand(0, 31);
    if (where == WhereCreation) nlb0 = fmt4k ? urand(1, 7) : urand(15, 63);
    // A looping list is read up to the bound of the walk at task creation,
    // one host round trip per pass, so loops get short transfers
    if (fault == FaultLoop) nlb0 = fmt4k ? urand(where == WhereCreation, 3) : urand(15, 31);
    if (fault == FaultBucket) kind = KindWrite;
    shape.fault = fault;
    shape.where = where;
    add_sgl_cmd(kind, ns, fmt4k, urand(0, 50000), nlb0, shape, slot);
  endtask

  // ---------------------------------------------------------------------------
  // SGL tests
  // ---------------------------------------------------------------------------
  function automatic void require_sgl();
    if (Sgl == 0) $fatal(1, "test %s needs a build with SGL on", test_name);
  endfunction

  // 512-byte format at SLBA 13 of 12 blocks over Data Blocks of 1,020, 4 and
  // 5,120 bytes, and the same first two blocks in the 4 KiB format
  task automatic sgl_example(task_kind_e kind, int ns, bit fmt4k);
    int slot;
    sgl_items.delete();
    push_block(1020);
    push_block(4);
    push_block(fmt4k ? 7168 : 5120);
    one_segment();
    add_sgl_items(kind, ns, fmt4k, fmt4k ? 3 : 13, fmt4k ? 1 : 11, Sgl1List, 1, slot);
  endtask

  localparam string SglShapeNames[7] = '{
      "SGL1 Data Block",
      "SGL1 Bit Bucket",
      "zero length",
      "bit bucket",
      "past the transfer",
      "segment chain",
      "list ends in a Segment"
  };

  task automatic test_sgl_shapes();
    int slot;
    require_sgl();
    for (int fmt = 0; fmt < 2; fmt++) begin
      sgl_example(KindWrite, 0, fmt);
      sgl_example(KindRead, 1, fmt);
      for (int shape = 0; shape < Shapes; shape++) begin
        int nlb0;
        nlb0 = fmt ? urand(0, 7) : urand(0, 63);
        add_sgl_cmd(KindWrite, shape % 4, fmt, urand(0, 50000), nlb0, named_shape(shape, 0), slot);
        add_sgl_cmd(KindRead, (shape + 1) % 4, fmt, urand(0, 50000), nlb0, named_shape(shape, 1),
                    slot);
      end
      wait_done(400000);
    end
    zero_host_reads = 1;
    for (int i = 0; i < 40; i++) begin
      random_sgl_cmd(($urandom % 2) ? KindWrite : KindRead, urand(0, 3));
      if (i % 8 == 7) wait_done(400000);
    end
    wait_done(400000);
    zero_host_reads = 0;
    foreach (shape_seen[name]) $display("shape %s: %0d", name, shape_seen[name]);
    foreach (SglShapeNames[i]) begin
      if (!shape_seen.exists(SglShapeNames[i])) begin
        $error("no command of shape %s", SglShapeNames[i]);
        errors++;
      end
    end
  endtask


  // Exact descriptor bounds. At task creation a command of two 4 KiB chunks
  // may take 8,192 / 2 + 16 = 4,112 descriptors before the cursor of its
  // second task, and at DMA time one task may take 2,064.
  task automatic sgl_bound_cmds();
    int slot;
    for (int over = 0; over < 2; over++) begin
      sgl_items.delete();
      push_block(100);
      repeat (4110 + over) sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(0), 0));
      push_block(8092);
      one_segment();
      add_sgl_items(($urandom % 2) ? KindWrite : KindRead, 4, 1, urand(0, 50000), 1, Sgl1List, 1,
                    slot);
      if (expected[slot].size() != 2 - over) $fatal(1, "creation bound case built wrong");
      for (int fmt = 0; fmt < 2; fmt++) begin
        sgl_items.delete();
        repeat (2063 + over) sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(0), 0));
        push_block(fmt ? 4096 : 512);
        one_segment();
        add_sgl_items(($urandom % 2) ? KindWrite : KindRead, 5 + fmt, fmt, 8 * urand(0, 5000), 0,
                      Sgl1List, 1, slot);
        if (expected[slot][0].sgl_status != (over ? StsInvalidSglCount : StsSuccess))
          $fatal(1, "DMA bound case built wrong");
      end
    end
  endtask

  localparam int FirstFaults[4] = '{FaultListAxi, FaultType, FaultLoop, FaultSegAlign};

  // Every fault at both walks: before the last task (so the walk at task
  // creation ends the command) and in the last task (so its DMA fails), in
  // both formats, beside good commands of other namespaces
  task automatic test_sgl_errors();
    require_sgl();
    for (int fault = 1; fault < Faults; fault++) begin
      for (int where = WhereCreation; where <= WhereLast; where++) begin
        for (int fmt = 0; fmt < 2; fmt++) begin
          int slot;
          int nlb0;
          sgl_shape_t shape;
          task_kind_e kind;
          kind = (fault == FaultBucket || $urandom % 2) ? KindWrite : KindRead;
          shape = named_shape(urand(2, Shapes - 1), kind == KindRead);
          shape.fault = fault;
          shape.where = where;
          if (fault == FaultByteFree) shape.style = 0;
          nlb0 = fmt ? urand(0, 7) : urand(0, 63);
          if (where == WhereCreation) nlb0 = fmt ? urand(1, 7) : urand(15, 63);
          add_sgl_cmd(kind, 2 * where + fmt - 2, fmt, urand(0, 50000), nlb0, shape, slot);
        end
      end
      random_prp_cmd(($urandom % 2) ? KindWrite : KindRead, 4);
      random_sgl_cmd(($urandom % 2) ? KindWrite : KindRead, 5);
      wait_done(1000000);
    end

    // Faults at byte 0, among them an error on the first list read, for
    // commands of one task and of several
    foreach (FirstFaults[i]) begin
      for (int tasks = 0; tasks < 2; tasks++) begin
        int slot;
        sgl_shape_t shape;
        shape = named_shape(3, 0);
        shape.fault = FirstFaults[i];
        shape.where = WhereFirst;
        add_sgl_cmd(KindWrite, i % 4, 1, urand(0, 50000), tasks ? urand(1, 7) : 0, shape, slot);
      end
    end
    wait_done(1000000);

    sgl_bound_cmds();
    wait_done(1000000);
  endtask


  // Bit Buckets covering a whole task and ending a task, in DmaToHost and in
  // DmaZeroHost. Tasks with no Data Block byte write nothing.
  task automatic test_sgl_bucket();
    int slot;
    require_sgl();
    for (int zero = 0; zero < 2; zero++) begin
      force_zero_host = zero;
      // 4 KiB format, three chunks
      sgl_items.delete();
      push_block(4096);
      push_bucket(4096);
      push_block(4096);
      one_segment();
      add_sgl_items(KindRead, 0, 1, 30, 2, Sgl1List, 1, slot);
      sgl_items.delete();
      push_block(3000);
      push_bucket(1096);
      push_block(8192);
      one_segment();
      add_sgl_items(KindRead, 1, 1, 40, 2, Sgl1List, 1, slot);
      sgl_items.delete();
      push_block(100);
      push_bucket(8092);
      push_block(4096);
      seg_start = '{0, 2};
      add_sgl_items(KindRead, 2, 1, 50, 2, Sgl1List, 0, slot);
      sgl_items.delete();
      push_block(4096);
      push_block(4000);
      push_bucket(96);
      push_bucket(4096);
      seg_start = '{0, 1, 3};
      add_sgl_items(KindRead, 3, 1, 60, 2, Sgl1List, 1, slot);
      sgl_items.delete();
      push_bucket(12288 + 4 * urand(0, 100));
      add_sgl_items(KindRead, 4, 1, 70, 2, Sgl1Bucket, 1, slot);
      // 512-byte format at SLBA 13, tasks of 1,536, 4,096 and 512 bytes
      sgl_items.delete();
      push_block(1536);
      push_bucket(4096);
      push_block(512);
      one_segment();
      add_sgl_items(KindRead, 5, 0, 13, 11, Sgl1List, 1, slot);
      sgl_items.delete();
      push_block(1000);
      push_bucket(536);
      push_block(4096);
      push_bucket(512);
      seg_start = '{0, 2};
      add_sgl_items(KindRead, 6, 0, 13, 11, Sgl1List, 1, slot);
      sgl_items.delete();
      push_bucket(1536);
      push_block(4092);
      push_bucket(4);
      push_bucket(512);
      one_segment();
      add_sgl_items(KindRead, 7, 0, 13, 11, Sgl1List, 1, slot);
      sgl_items.delete();
      push_bucket(6144);
      add_sgl_items(KindRead, 0, 0, 13, 11, Sgl1Bucket, 1, slot);
      wait_done(400000);
    end
    force_zero_host = 0;
  endtask

  // A list fault in the middle of a buffer line, after a data piece, then
  // other namespaces' tasks that take the failed task's read ID. Their bytes
  // must not carry anything of the failed task.
  task automatic test_sgl_mark();
    int hits;
    int faults[4] = '{FaultListAxi, FaultGranLength, FaultType, FaultShort};
    require_sgl();
    hits = 0;
    for (int round = 0; round < 12; round++) begin
      int failed;
      int last_read;
      int failed_id;
      int first_other;
      sgl_shape_t shape;
      shape = named_shape(3, 0);
      shape.fault = faults[round%4];
      shape.where = WhereLast;
      shape.style = 2;
      add_sgl_cmd(KindWrite, 0, round % 2, urand(0, 50000), 0, shape, failed, 1);
      wait_done(400000);
      first_other = next_slot;
      for (int i = 0; i < 8; i++) begin
        int slot;
        sgl_shape_t other;
        other = named_shape(5, 0);
        add_sgl_cmd(KindWrite, 1 + i % 3, $urandom % 2, urand(0, 50000), 0, other, slot);
        wait_done(400000);
      end
      last_read = -1;
      foreach (data_read_log[i]) if (data_read_log[i].slot == failed) last_read = i;
      if (last_read < 0) continue;
      failed_id = data_read_log[last_read].id;
      for (int i = last_read + 1; i < data_read_log.size(); i++) begin
        if (data_read_log[i].id == failed_id && data_read_log[i].slot != failed) begin
          if (data_read_log[i].slot >= first_other) hits++;
          break;
        end
      end
    end
    $display("error mark: %0d failed tasks followed on their read ID by another namespace", hits);
    if (hits == 0) begin
      $error("no task took the read ID of a task that failed mid-line");
      errors++;
    end
  endtask

  // A write of eight chunks in namespace 0 whose list has one Data Block per
  // segment, with list reads taking 3,000 cycles each. Writes of the other
  // namespaces must split within 2,500 cycles while its cursors wait, both
  // before its first task and between its tasks. Beside it, commands whose
  // first descriptor is bad must not split before their other list reads
  // have returned.
  task automatic test_sgl_park();
    int slot;
    int waited;
    sgl_shape_t shape;
    require_sgl();
    list_extra_latency = 3000;
    shape = named_shape(3, 0);
    shape.style = 2;
    shape.max_items = 1;
    shape.zeros = 0;
    add_sgl_cmd(KindWrite, 0, 1, urand(0, 50000), 7, shape, slot);

    // A bad first descriptor in a long segment, found while the next beats
    // of the segment are still being read: the split must wait for them
    for (int i = 0; i < 4; i++) begin
      int other;
      sgl_shape_t early;
      early = named_shape(7, 0);
      early.fault = FaultType;
      early.where = WhereFirst;
      add_sgl_cmd(KindWrite, 4 + i, 1, urand(0, 50000), 3, early, other);
    end
    repeat (20) @(posedge clk);
    writes_beside_dsm(slot, 2500, "a slow SGL list");
    waited = 0;
    while (cmds[slot].task_count < 2 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    writes_beside_dsm(slot, 2500, "a slow SGL list");
    wait_done(400000);
    list_extra_latency = 0;
  endtask

  // Random PRP and SGL commands of eight namespaces, some with list faults,
  // with Write Zeroes and Flush whose DPTR holds an SGL
  task automatic test_sgl_mixed();
    require_sgl();
    for (int batch = 0; batch < 6; batch++) begin
      zero_host_reads = batch % 2;
      for (int i = 0; i < 16; i++) begin
        int ns;
        int pick;
        int slot;
        task_kind_e kind;
        ns   = urand(0, 7);
        pick = urand(0, 9);
        kind = ($urandom % 2) ? KindWrite : KindRead;
        if (pick < 4) begin
          random_prp_cmd(kind, ns);
        end else if (pick < 7) begin
          random_sgl_cmd(kind, ns);
        end else if (pick == 7) begin
          random_sgl_cmd(kind, ns, urand(1, Faults - 1), urand(WhereAny, WhereLast));
        end else if (pick == 8) begin
          add_cmd(($urandom % 2) ? KindZeroes : KindFlush, ns, $urandom % 2, urand(0, 5000), urand(
                  0, 40), 0, 0, 0, slot);
          cmds[slot].c.sgl  = 1'b1;
          cmds[slot].c.prp1 = {$urandom, $urandom};
          cmds[slot].c.prp2 = {$urandom, $urandom};
          cmd_q.push_back(cmds[slot].c);
        end else begin
          add_dsm(ns, $urandom % 2, urand(1, 40), 1, 4 * urand(0, 1023), 0, slot);
          cmd_q.push_back(cmds[slot].c);
        end
      end
      wait_done(1000000);
    end
    zero_host_reads = 0;
    check_guards();
  endtask

  // Expected result of moving a DSM range list over SGL: one walk from SGL1
  // over the list's bytes, bounded like one task at DMA time, with a
  // descriptor error winning over an AXI error on range bytes before it
  function automatic status_t dsm_list_status(int slot);
    longint unsigned total;
    int count;
    total = xfer_bytes(slot);
    sgl_walk(slot);
    count = count_at(slot, total - 1);
    if (count < 0) begin
      return (cmds[slot].walk_fail_count > int'(SglTaskDescBound)) ? StsInvalidSglCount :
          cmds[slot].walk_status;
    end
    if (count > int'(SglTaskDescBound)) return StsInvalidSglCount;
    if (data_page_error(slot, 0, total)) return StsDataTransferError;
    return StsSuccess;
  endfunction

  // Lay the list bytes of a DSM over an SGL of the given shape and fault.
  // Returns 0 when the fault could not be placed or gives another status.
  function automatic bit dsm_try_build(int slot, sgl_shape_t shape, byte unsigned bytes[$],
                                       output status_t status);
    longint unsigned total;
    int force_at;
    int last_from;
    bit final_last;
    total = xfer_bytes(slot);
    alloc_slot = slot;
    final_last = shape.final_last;
    if (shape.fault != FaultNone) shape.sgl1 = Sgl1List;
    if (shape.fault == FaultListAxi && (shape.max_items == 0 || shape.max_items > 40))
      shape.max_items = 8;
    if (shape.sgl1 != Sgl1List) begin
      longint unsigned length;
      length = total + (shape.extra ? 4 * urand(0, 300) : 0);
      sgl_items.delete();
      sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(length), length));
      sgl_lay_out(Sgl1Data, 1);
    end else begin
      sgl_make_items(total, 0, shape);
      force_at  = -1;
      last_from = -1;
      if (shape.fault != FaultNone) begin
        if (!pick_fault_item(slot, WhereAny, total, 0)) return 0;
        case (shape.fault)
          FaultShort: begin
            while (sgl_items.size() > fault_item) void'(sgl_items.pop_back());
            if (sgl_items.size() == 0)
              sgl_items.push_back(data_item(SglDataBlock, sgl_data_alloc(0), 0));
          end
          FaultDataAxi: begin
            if (sgl_items[fault_item].sgl_type != SglDataBlock || sgl_items[fault_item].length == 0)
              return 0;
            sgl_items[fault_item].addr = sgl_data_alloc_page(sgl_items[fault_item].length);
            bad_read_page[sgl_items[fault_item].addr>>12] = 1;
          end
          FaultSegAlign, FaultSegLength, FaultSegZero: force_at = fault_item;
          FaultLoop, FaultListAxi: if (fault_item != 0) force_at = fault_item;
          FaultSegInLast: begin
            last_from  = fault_item;
            final_last = 1;
          end
          default: ;
        endcase
      end
      sgl_cut(sgl_items.size(), shape.max_items, force_at, last_from);
      sgl_lay_out(Sgl1List, final_last);
      if (shape.fault != FaultNone && shape.fault != FaultShort && shape.fault != FaultDataAxi)
        sgl_put_fault(shape.fault, 0);
    end
    sgl_write_plan(slot);
    status = dsm_list_status(slot);
    if (shape.fault == FaultNone) begin
      if (cmds[slot].walk_fails || status != StsSuccess)
        $fatal(1, "slot %0d: the walk fails a range list built without a fault", slot);
      check_walk_extents(slot);
    end else if (status != fault_status(shape.fault)) begin
      return 0;
    end

    // The range bytes go where the walk lays them
    foreach (cmds[slot].extents[i]) begin
      sgl_extent_t extent;
      extent = cmds[slot].extents[i];
      for (longint unsigned b = 0; b < extent.length; b++) begin
        mem[extent.addr+b] = bytes[extent.start+b];
      end
    end
    return 1;
  endfunction

  // Pages from the next free list and data pages on, so that a slow list
  // shares no page with another command
  function automatic void sgl_fresh_pages(output longint unsigned list_page,
                                          output longint unsigned data_page);
    sgl_list_next = ((sgl_list_next >> 12) + 1) << 12;
    sgl_data_next = ((sgl_data_next >> 12) + 1) << 12;
    list_page = sgl_list_next >> 12;
    data_page = sgl_data_next >> 12;
  endfunction

  // DSM with deallocate whose range list is given by an SGL of the given
  // shape. The ranges are made as for a PRP list, and the expected result
  // comes from the list (its error, if any, with no task) and then from the
  // ranges (LBA Out of Range with no task, or the deallocate tasks).
  task automatic add_sgl_dsm(int ns, bit fmt4k, int ranges, sgl_shape_t shape, output int slot,
                             input int over_at = -1, input int over_by = 1, input int slow = 0);
    byte unsigned bytes[$];
    status_t range_status;
    status_t list_status;
    exp_task_t tasks[$];
    longint unsigned list_page;
    longint unsigned data_page;
    add_dsm(ns, fmt4k, ranges, 1, 0, 0, slot, over_at, over_by);
    for (int i = 0; i < 16 * ranges; i++) bytes.push_back(mem_rd(cmds[slot].pages[0] + i));
    range_status = cmds[slot].split_status;
    tasks = expected[slot];
    expected[slot] = {};
    cmds[slot].c.sgl = 1'b1;
    cmds[slot].responses = 0;
    cmds[slot].planned = 0;
    if (slow != 0) sgl_fresh_pages(list_page, data_page);
    // Data blocks of the list start and end in beats of their own
    sgl_data_next = (sgl_data_next + 63) & ~64'h3f;
    for (int attempt = 0; !dsm_try_build(slot, shape, bytes, list_status); attempt++) begin
      if (attempt == 100)
        $fatal(1, "no range list of fault %0d found for slot %0d", shape.fault, slot);
    end
    sgl_data_next = (sgl_data_next + 63) & ~64'h3f;
    if (slow != 0) begin
      for (longint unsigned page = list_page; page <= sgl_list_next >> 12; page++)
      slow_read_page[page] = slow;
      for (longint unsigned page = data_page; page <= sgl_data_next >> 12; page++)
      slow_read_page[page] = slow;
      sgl_fresh_pages(list_page, data_page);
    end
    if (list_status != StsSuccess) begin
      cmds[slot].split_status = list_status;
    end else begin
      cmds[slot].split_status = range_status;
      if (range_status == StsSuccess) expected[slot] = tasks;
    end
    if (trace)
      $display(
          "slot %0d SGL DSM ns %0d %0d ranges fault %0d: %0d extents, split %h, %0d tasks",
          slot,
          ns,
          ranges,
          shape.fault,
          cmds[slot].extents.size(),
          cmds[slot].split_status,
          expected[slot].size()
      );
  endtask

  // List shapes of range lists: pieces of 4 to 12 bytes or of up to 160
  // bytes in segment chains through a Last Segment or ending in a Segment,
  // one Last Segment, SGL1 a Data Block, zero-length blocks and bytes past
  // the list, and blocks of up to 16 KiB
  function automatic sgl_shape_t dsm_shape(int index);
    sgl_shape_t shape;
    shape.sgl1 = Sgl1List;
    shape.style = 1;
    shape.max_items = urand(1, 4);
    shape.final_last = 1;
    shape.buckets = 0;
    shape.zeros = 0;
    shape.extra = 0;
    shape.fault = FaultNone;
    shape.where = WhereAny;
    case (index % 7)
      0: shape.style = 3;
      1: shape.final_last = 0;
      2: shape.max_items = 0;
      3: shape.sgl1 = Sgl1Data;
      4: begin
        shape.style = 2;
        shape.zeros = 1;
        shape.extra = 1;
      end
      5: shape.style = 0;
      default: begin
        shape.style = 3;
        shape.max_items = 0;
      end
    endcase
    return shape;
  endfunction

  // SGL DSMs of namespaces 0 to 3 beside PRP DSMs of namespaces 4 to 7, in
  // both formats: every list shape, ranges past the end and ending exactly
  // there, every list fault (no task), and a slow list of namespace 0 while
  // namespaces 1 to 3 split a PRP DSM, an SGL DSM and writes
  task automatic test_sgl_dsm();
    int slot;
    int dsm_slot;
    int first;
    int waited;
    int ranges;
    sgl_shape_t shape;
    require_sgl();

    for (int i = 0; i < 28; i++) begin
      add_sgl_dsm(i % 4, (i / 4) % 2, urand(1, 256), dsm_shape(i), slot);
      cmd_q.push_back(cmds[slot].c);
      add_dsm(4 + i % 4, i % 2, urand(1, 40), 1, 4 * urand(0, 1023), 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    wait_done(400000);

    for (int i = 0; i < 8; i++) begin
      ranges = urand(1, 256);
      add_sgl_dsm(i % 4, i % 2, ranges, dsm_shape(i), slot, urand(0, ranges - 1), urand(1, 3));
      cmd_q.push_back(cmds[slot].c);
      add_sgl_dsm(i % 4, i % 2, ranges, dsm_shape(i + 1), slot, urand(0, ranges - 1), 0);
      cmd_q.push_back(cmds[slot].c);
      random_prp_cmd(KindWrite, 4 + i % 4);
    end
    wait_done(400000);

    // Faults, some of them in lists with a range past the end too
    for (int fault = 1; fault < Faults; fault++) begin
      for (int k = 0; k < 2; k++) begin
        shape = dsm_shape(urand(0, 6));
        shape.fault = fault;
        ranges = urand(2, 256);
        add_sgl_dsm(fault % 4, k, ranges, shape, slot, k ? urand(0, ranges - 1) : -1);
        cmd_q.push_back(cmds[slot].c);
      end
      random_prp_cmd(KindWrite, 4 + fault % 4);
      random_prp_cmd(KindRead, 4 + fault % 4);
    end
    wait_done(400000);

    // Slow list: 3,000 cycles for every read of its segments and ranges
    shape = dsm_shape(0);
    shape.style = 1;
    shape.max_items = 2;
    add_sgl_dsm(0, 1, 40, shape, dsm_slot, -1, 1, 3000);
    cmd_q.push_back(cmds[dsm_slot].c);
    repeat (200) @(posedge clk);
    first = next_slot;
    add_dsm(1, 0, urand(1, 40), 1, 4 * urand(0, 1023), 0, slot);
    cmd_q.push_back(cmds[slot].c);
    add_sgl_dsm(2, 0, urand(1, 64), dsm_shape(urand(1, 3)), slot);
    cmd_q.push_back(cmds[slot].c);
    add_sgl_dsm(2, 1, urand(1, 64), dsm_shape(urand(1, 3)), slot);
    cmd_q.push_back(cmds[slot].c);
    for (int i = 0; i < 4; i++) begin
      add_cmd(KindWrite, 3, 1, urand(0, 5000), urand(0, 1), 0, 0, 0, slot);
      cmd_q.push_back(cmds[slot].c);
    end
    waited = 0;
    while (!slots_split(
        first
    ) && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!slots_split(first)) begin
      $error("commands of other namespaces wait behind a slow SGL range list");
      errors++;
    end
    if (cmds[dsm_slot].done) begin
      $error("the slow SGL range list finished early, so the test shows nothing");
      errors++;
    end
    $display("other namespaces split in %0d cycles beside the slow range list", waited);
    wait_done(400000);
    slow_read_page.delete();
    $display("range-list buffers returned: %0d", list_bufs_returned);
  endtask

  // SGL writes of 32 KiB with a fixed host latency and no back-pressure:
  // SGL1 a Data Block, then a Last Segment of two Data Blocks
  task automatic test_sgl_throughput();
    require_sgl();
    backpressure = 0;
    check_data = 0;
    host_min_latency = 40;
    host_max_latency = 40;
    for (int variant = 0; variant < 2; variant++) begin
      real rate;
      for (int i = 0; i < 48; i++) begin
        int slot;
        sgl_items.delete();
        if (variant == 0) begin
          push_block(32768);
          add_sgl_items(KindWrite, i % 4, 1, 64 * i, 7, Sgl1Data, 1, slot);
        end else begin
          int split;
          split = 4 * urand(1, 8191);
          push_block(split);
          push_block(32768 - split);
          one_segment();
          add_sgl_items(KindWrite, i % 4, 1, 64 * i, 7, Sgl1List, 1, slot);
        end
      end
      measure_stream(0, 400000);
      rate = 64.0 * stream_lines / real'(stream_last - stream_first + 1);
      $display("SGL write throughput, %s: %0d lines in %0d cycles, %0.1f bytes per cycle",
               variant ? "Last Segment of two Data Blocks" : "SGL1 a Data Block", stream_lines,
               stream_last - stream_first + 1, rate);
      if (stream_lines != 48 * 512) begin
        $error("%0d buffer lines written, expected %0d", stream_lines, 48 * 512);
        errors++;
      end
    end
  endtask

  // Multi-chunk SGL writes all on namespace 0, as many as eight submission
  // queues of depth 8 hold, each 32 KiB with SGL1 a Last Segment of two Data
  // Blocks. In the first pass tasks are released as soon as they are created,
  // so nothing downstream holds the splitter and the task rate shows how fast
  // the namespace's lists are walked. The splitter takes three cycles per SGL
  // task and about nine more per command, so no walker gets past about 0.24
  // tasks per cycle here. Walking one command per list round trip adds the
  // round trip (41 cycles) and a few walker steps to every command, which
  // gives at most 0.11. We ask for 0.2, which needs all but about seven
  // cycles of each round trip hidden behind the commands ahead. The second
  // pass moves the data and must reach the unique-write target of 21 bytes
  // per cycle.
  task automatic test_sgl_prefetch();
    longint task_first;
    longint task_last;
    longint task_count;
    real split_rate;
    real read_rate;
    require_sgl();
    backpressure = 0;
    check_data = 0;
    host_min_latency = 40;
    host_max_latency = 40;
    for (int pass = 0; pass < 2; pass++) begin
      do_dma = pass == 1;
      for (int i = 0; i < 64; i++) begin
        int slot;
        int split;
        sgl_items.delete();
        split = 4 * urand(1, 8191);
        push_block(split);
        push_block(32768 - split);
        one_segment();
        add_sgl_items(KindWrite, 0, 1, 64 * i, 7, Sgl1List, 1, slot);
      end
      if (pass == 0) begin
        task_count = 0;
        task_first = -1;
        task_last  = 0;
        fork
          forever begin
            @(posedge clk);
            if (task_new_valid && task_new_ready) begin
              if (task_first < 0) task_first = cycle;
              task_last = cycle;
              task_count++;
            end
          end
          wait_done(200000);
        join_any
        disable fork;
        split_rate = real'(task_count) / real'(task_last - task_first + 1);
        $display(
            "SGL prefetch, split: %0d tasks in %0d cycles, %0.3f tasks per cycle (%0.1f bytes per cycle)",
            task_count, task_last - task_first + 1, split_rate, 4096.0 * split_rate);
        if (task_count != 64 * 8 || split_rate < 0.2) begin
          $error("one namespace split %0d tasks at %0.3f per cycle, expected 512 at 0.2 or more",
                 task_count, split_rate);
          errors++;
        end
      end else begin
        measure_stream(0, 400000);
        read_rate = 64.0 * stream_lines / real'(stream_last - stream_first + 1);
        $display("SGL prefetch, data: %0d lines in %0d cycles, %0.1f bytes per cycle",
                 stream_lines, stream_last - stream_first + 1, read_rate);
        if (stream_lines != 64 * 512 || read_rate < 21.0) begin
          $error("%0d buffer lines written at %0.1f bytes per cycle, expected %0d at 21 or more",
                 stream_lines, read_rate, 64 * 512);
          errors++;
        end
      end
    end
    do_dma = 1;
  endtask

  // Trace of the host channels with +trace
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
    void'($value$plusargs("sgl_pct=%d", sgl_pct));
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
      "sgl_shapes": test_sgl_shapes();
      "sgl_errors": test_sgl_errors();
      "sgl_bucket": test_sgl_bucket();
      "sgl_mark": test_sgl_mark();
      "sgl_park": test_sgl_park();
      "sgl_mixed": test_sgl_mixed();
      "sgl_dsm": test_sgl_dsm();
      "sgl_throughput": test_sgl_throughput();
      "sgl_prefetch": test_sgl_prefetch();
      "ns_writes": test_ns_isolation(DmaToHost);
      "ns_zero": test_ns_isolation(DmaZeroHost);
      "ns_reads": test_ns_isolation(DmaToBuffer);
      "ns_mixed": test_ns_mixed();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (50) @(posedge clk);
    if (!dma_idle) begin
      $error("dma_idle low after the test");
      errors++;
    end
    $display("%s: %0d tasks, %0d splits, %0d DMA responses, %0d read beats", test_name,
             tasks_total, splits_total, dma_done_total, r_beats);
    if (bound_reads) begin
      $display(
          "read room: bound %0d, %0d falls (%0d cycles held), %0d cycles with no room for a 4 KiB read",
          read_bound_top, bound_falls, bound_held, room_short_cycles);
      if (room_short_cycles == 0) begin
        $error("the read room never held back a 4 KiB read");
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
