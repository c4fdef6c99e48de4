// Unit testbench of cbg_sq_fetch
module tb_sq_fetch
  import cbg_pkg::*;
#(
    parameter int unsigned Sgl = 0
);

  function automatic cbg_cfg_t unit_config();
    cbg_cfg_t c;
    c = CbgCfgFull;
    c.Sgl = Sgl;
    return c;
  endfunction

  localparam cbg_cfg_t Cfg = unit_config();
  localparam int unsigned NumQueues = Cfg.NumQueues;
  localparam int unsigned NumNs = Cfg.NumNs;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam longint unsigned BaseRegion = 64'h0000_0001_0000_0000;
  localparam longint unsigned QueueStride = 64'h1_0000;
  localparam int unsigned Watchdog = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT ports
  glb_cfg_t                 glb_cfg;
  ns_cfg_t                  ns_cfg            [    NumNs];
  logic                     sq_db_valid;
  doorbell_t                sq_db;
  logic                     tbl_wr_valid;
  tbl_wr_t                  tbl_wr;
  logic                     host_ar_valid;
  logic                     host_ar_ready;
  haxi_ar_t                 host_ar;
  logic                     host_r_valid;
  logic                     host_r_ready;
  haxi_r_t                  host_r;
  logic                     cmd_valid;
  logic                     cmd_ready;
  cmd_t                     cmd;
  logic         [NumNs-1:0] cmd_ns_ready;
  logic                     cmd_open_valid;
  logic                     cmd_open_ready;
  cmd_open_t                cmd_open;
  logic                     admin_sqe_valid;
  logic                     admin_sqe_ready;
  admin_sqe_t               admin_sqe;
  logic                     slot_free_valid;
  slot_free_t               slot_free;
  logic                     cq_consumed_valid;
  cq_consumed_t             cq_consumed;
  logic         [NumNs-1:0] ns_eligible;
  logic                     dispatch_valid;
  dispatch_t                dispatch;
  qptr_t                    sq_head           [NumQueues];
  qid_t                     sq_count_qid;
  logic         [  SlotW:0] sq_count;
  logic                     slots_idle;
  event_t                   events;

  cbg_sq_fetch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .glb_cfg          (glb_cfg),
      .ns_cfg           (ns_cfg),
      .sq_db_valid      (sq_db_valid),
      .sq_db            (sq_db),
      .tbl_wr_valid     (tbl_wr_valid),
      .tbl_wr           (tbl_wr),
      .host_ar_valid    (host_ar_valid),
      .host_ar_ready    (host_ar_ready),
      .host_ar          (host_ar),
      .host_r_valid     (host_r_valid),
      .host_r_ready     (host_r_ready),
      .host_r           (host_r),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd              (cmd),
      .cmd_ns_ready     (cmd_ns_ready),
      .cmd_open_valid   (cmd_open_valid),
      .cmd_open_ready   (cmd_open_ready),
      .cmd_open         (cmd_open),
      .admin_sqe_valid  (admin_sqe_valid),
      .admin_sqe_ready  (admin_sqe_ready),
      .admin_sqe        (admin_sqe),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .cq_consumed_valid(cq_consumed_valid),
      .cq_consumed      (cq_consumed),
      .ns_eligible      (ns_eligible),
      .dispatch_valid   (dispatch_valid),
      .dispatch         (dispatch),
      .sq_head          (sq_head),
      .sq_count_qid     (sq_count_qid),
      .sq_count         (sq_count),
      .slots_idle       (slots_idle),
      .events           (events)
  );

  // ---------------------------------------------------------------------------
  // Random numbers (xorshift, so every simulator draws the same sequence)
  // ---------------------------------------------------------------------------

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state[47:16]);
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs set by each test
  // ---------------------------------------------------------------------------

  string test_name;
  int unsigned seed;
  longint cycle = 0;
  longint last_activity = 0;

  int ar_ready_pct = 80;
  int r_valid_pct = 80;
  int latency_min = 4;
  int latency_max = 40;
  int open_ready_pct = 80;
  int cmd_ready_pct = 80;
  int admin_ready_pct = 70;
  int free_delay_max = 60;
  int consume_delay_max = 30;
  bit hold_frees = 1'b0;
  bit hold_consume = 1'b0;
  bit check_cq_room = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;


  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------

  int unsigned sq_entries  [NumQueues];
  int unsigned sq_tail_m   [NumQueues];
  int unsigned sq_taken_idx[NumQueues];
  int unsigned sq_cqid_m   [NumQueues];
  bit          sq_on       [NumQueues];
  sqe_t        sq_pending  [NumQueues]        [$];
  int unsigned sq_opened   [NumQueues];
  int unsigned sq_held_m   [NumQueues];
  int unsigned cq_entries_m[NumQueues];

  line_t       host_mem    [longint unsigned];
  bit          error_lines [longint unsigned];

  typedef struct {
    int q;
    int unsigned ptr;
    int unsigned count;
  } ar_record_t;

  ar_record_t ar_log[$];
  int unsigned cq_fetched[NumQueues];
  int unsigned cq_consumed_total[NumQueues];

  cmd_t expected_cmd[NumNs][$];
  admin_sqe_t expected_admin[$];

  bit slot_busy[NumSlots];
  int slot_sqid[NumSlots];
  int slot_cqid[NumSlots];

  typedef struct {
    int slot;
    int sqid;
    int cqid;
    longint due;
  } free_t;

  free_t pending_frees[$];

  typedef struct {
    int cqid;
    longint due;
  } consume_t;

  consume_t pending_consumes[$];
  cq_consumed_t forced_consumes[$];
  int unsigned consume_backlog[NumQueues];

  longint unsigned dispatched_bytes[NumNs];
  bit measuring = 1'b0;
  int fetch_errors = 0;
  int first_errors = 0;
  int bad_doorbells = 0;
  int open_count = 0;
  int cmd_count = 0;
  int admin_count = 0;
  int unsigned next_cid = 1;

  int errors = 0;

  function automatic void err(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic longint unsigned sq_base(int q);
    return BaseRegion + QueueStride * longint'(q);
  endfunction

  function automatic int unsigned ring_distance(int unsigned from, int unsigned to, int unsigned n);
    return (to + n - from) % n;
  endfunction

  // Status an SQE must complete with, from the NVMe rules the unit applies
  function automatic status_t model_status(int q, sqe_t s);
    int ns;
    ns_cfg_t c;
    logic [64:0] last_lba;
    longint unsigned bytes;
    if (q == 0) return StsSuccess;
    if (!(s.opcode inside {8'h00, 8'h01, 8'h02, 8'h08, 8'h09})) return StsInvalidOpcode;
    if (s.opcode == 8'h00 && s.nsid == 32'hFFFF_FFFF) ns = 0;
    else if (s.nsid >= 1 && s.nsid <= NumNs) ns = int'(s.nsid) - 1;
    else return StsInvalidNamespace;
    c = ns_cfg[ns];
    if (!c.enabled) return StsInvalidNamespace;
    // Namespace Not Ready, DNR clear
    if (c.slot_floor == 0 && c.slot_cap == 0) return {3'd0, 8'h82};
    if (s.fuse != 0) return StsInvalidField;
    // PSDT 11b is reserved, and without SGL support only 00b is taken
    if (s.psdt == 2'b11 || (Sgl == 0 && s.psdt != 0)) return StsInvalidField;
    if (s.opcode inside {8'h01, 8'h02, 8'h08}) begin
      last_lba = 65'({s.cdw11, s.cdw10}) + 65'(s.cdw12[15:0]) + 65'd1;
      if (last_lba > 65'(c.size_lbas)) return StsLbaOutOfRange;
    end
    if (s.opcode inside {8'h01, 8'h02} && glb_cfg.mdts_log2 != 0) begin
      bytes = (longint'(s.cdw12[15:0]) + 1) * ((c.lba_fmt == LbaFmt4k) ? 4096 : 512);
      if (bytes > (longint'(4096) << glb_cfg.mdts_log2)) return StsInvalidField;
    end
    if (model_uses_sgl(s)) return model_sgl1_status(s, c);
    return StsSuccess;
  endfunction

  // Read, Write and Dataset Management take SGL1 from DPTR; Flush and Write
  // Zeroes ignore DPTR
  function automatic bit model_uses_sgl(sqe_t s);
    return Sgl != 0 && s.psdt inside {2'b01, 2'b10} && s.opcode inside {8'h01, 8'h02, 8'h09};
  endfunction

  // Bytes the command moves: LBAs for Read and Write, 16-byte ranges for DSM
  function automatic longint unsigned model_xfer_bytes(sqe_t s, ns_cfg_t c);
    if (s.opcode == 8'h09) return (longint'(s.cdw10[7:0]) + 1) * 16;
    return (longint'(s.cdw12[15:0]) + 1) * ((c.lba_fmt == LbaFmt4k) ? 4096 : 512);
  endfunction

  // SGL1 rules, with the descriptor read byte by byte: address in bytes 0-7,
  // length in bytes 8-11, identifier in byte 15 (type in its high nibble)
  function automatic status_t model_sgl1_status(sqe_t s, ns_cfg_t c);
    longint unsigned address;
    longint unsigned length;
    int unsigned desc_type;
    int unsigned subtype;
    address = s.prp1;
    length = longint'(s.prp2[31:0]);
    desc_type = int'(s.prp2[63:60]);
    subtype = int'(s.prp2[59:56]);
    if (subtype != 0 || desc_type > 3) return StsSglTypeInvalid;
    if (desc_type == 1 && s.opcode != 8'h02) return StsSglTypeInvalid;
    if (desc_type >= 2) begin
      if (address % 8 != 0 || length == 0 || length % 16 != 0) return StsInvalidSglSegment;
      return StsSuccess;
    end
    if ((desc_type == 0 && address % 4 != 0) || length % 4 != 0) return StsSglGranularity;
    if (length < model_xfer_bytes(s, c)) return StsDataSglLength;
    return StsSuccess;
  endfunction

  function automatic int model_ns(sqe_t s);
    if (s.opcode == 8'h00 && s.nsid == 32'hFFFF_FFFF) return 0;
    return int'(s.nsid) - 1;
  endfunction

  // Command the dispatcher must send for a checked SQE
  function automatic cmd_t model_cmd(int q, int slot, sqe_t s);
    cmd_t c;
    int   ns;
    ns = model_ns(s);
    c = '0;
    c.slot = slot_t'(slot);
    c.sqid = qid_t'(q);
    c.cid = s.cid;
    case (s.opcode)
      8'h00:   c.kind = KindFlush;
      8'h01:   c.kind = KindWrite;
      8'h02:   c.kind = KindRead;
      8'h08:   c.kind = KindZeroes;
      default: c.kind = KindDealloc;
    endcase
    c.ns = ns_t'(ns);
    c.domain = ns_cfg[ns].domain;
    c.lba_fmt = ns_cfg[ns].lba_fmt;
    c.dedup = ns_cfg[ns].dedup;
    c.verify = ns_cfg[ns].verify;
    c.const_time = ns_cfg[ns].const_time;
    if (s.opcode inside {8'h01, 8'h02, 8'h08}) begin
      c.fua  = s.cdw12[30];
      c.slba = {s.cdw11, s.cdw10};
      c.nlb  = s.cdw12[15:0];
    end
    if (s.opcode == 8'h09) begin
      c.deallocate = s.cdw11[2];
      c.dsm_ranges = s.cdw10[7:0];
    end
    c.sgl  = model_uses_sgl(s);
    c.prp1 = s.prp1;
    c.prp2 = s.prp2;
    return c;
  endfunction

  function automatic int unsigned model_bytes(cmd_t c);
    if (c.kind == KindRead || c.kind == KindWrite) begin
      return (int'(c.nlb) + 1) * ((c.lba_fmt == LbaFmt4k) ? 4096 : 512);
    end
    return 0;
  endfunction

  // Watchdog, with the state of every queue still holding SQEs
  initial begin
    #(2 * Watchdog);
    for (int q = 0; q < NumQueues; q++) begin
      if (sq_pending[q].size() != 0) begin
        $display(
            "q%0d: %0d pending, fetch %0d tail %0d busy %0d slot wait %0d cq wait %0d held %0d", q,
            sq_pending[q].size(), u_dut.u_table.sq_fetch[q], u_dut.u_table.sq_tail[q],
            u_dut.u_table.sq_busy[q], u_dut.u_table.sq_slot_wait[q], u_dut.u_table.sq_cq_wait[q],
            sq_held_m[q]);
      end
    end
    for (int q = 0; q < NumQueues; q++) begin
      if (sq_pending[q].size() != 0) begin
        $display("q%0d head nsid %0d opc %h wait ns %0d known %0d taken idx %0d head %0d", q,
                 sq_pending[q][0].nsid, sq_pending[q][0].opcode, u_dut.u_table.sq_wait_ns[q],
                 u_dut.u_table.sq_wait_ns_known[q], sq_taken_idx[q], u_dut.u_table.sq_head_q[q]);
      end
    end
    for (int n = 0; n < 10; n++) begin
      $display("ns %0d floor %0d/%0d shared %0d/%0d", n, u_dut.u_slots.floor_used[n],
               ns_cfg[n].slot_floor, u_dut.u_slots.shared_used[n], ns_cfg[n].slot_cap);
    end
    $display("shared total %0d admin %0d", u_dut.u_slots.shared_total, u_dut.u_slots.admin_used);
    $fatal(1, "watchdog: %0d cycles", Watchdog);
  end

  // ---------------------------------------------------------------------------
  // Drivers of table writes and doorbells
  // ---------------------------------------------------------------------------

  tbl_wr_t table_queue[$];
  doorbell_t doorbell_queue[$];

  always @(posedge clk) begin
    tbl_wr_valid <= 1'b0;
    sq_db_valid  <= 1'b0;
    if (rst_n) begin
      if (table_queue.size() != 0) begin
        tbl_wr_valid <= 1'b1;
        tbl_wr <= table_queue.pop_front();
      end
      if (doorbell_queue.size() != 0) begin
        sq_db_valid <= 1'b1;
        sq_db <= doorbell_queue.pop_front();
      end
    end
  end

  task automatic table_write(tbl_id_e id, int index, int word, logic [31:0] data);
    tbl_wr_t w;
    w.table_id = id;
    w.index = 8'(index);
    w.word = 4'(word);
    w.data = data;
    table_queue.push_back(w);
  endtask

  task automatic setup_cq(int c, int entries);
    cq_entries_m[c] = entries;
    table_write(TblCq, c, 0, 32'h2000_0000);
    table_write(TblCq, c, 1, 32'h0);
    table_write(TblCq, c, 2, 32'(entries - 1));
    table_write(TblCq, c, 3, 32'h1);
  endtask

  task automatic write_sq_word3(int q, int prio, bit stopped, bit enabled);
    table_write(TblSq, q, 3, {28'b0, 2'(prio), stopped, enabled});
  endtask

  task automatic setup_sq(int q, int entries, int cqid, int prio);
    longint unsigned base;
    base = sq_base(q);
    sq_entries[q] = entries;
    sq_tail_m[q] = 0;
    sq_taken_idx[q] = 0;
    sq_cqid_m[q] = cqid;
    sq_on[q] = 1'b1;
    table_write(TblSq, q, 0, base[31:0]);
    table_write(TblSq, q, 1, base[63:32]);
    table_write(TblSq, q, 2, {8'b0, 8'(cqid), 16'(entries - 1)});
    write_sq_word3(q, prio, 1'b0, 1'b1);
  endtask

  task automatic ring(int q, int value);
    doorbell_t d;
    d.qid   = qid_t'(q);
    d.value = qptr_t'(value);
    doorbell_queue.push_back(d);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // SQE submission
  // ---------------------------------------------------------------------------

  function automatic sqe_t make_sqe(logic [7:0] opcode, logic [31:0] nsid, longint unsigned slba,
                                    int nlb);
    sqe_t s;
    s = '0;
    s.opcode = opcode;
    s.cid = 16'(next_cid);
    next_cid++;
    s.nsid  = nsid;
    s.prp1  = {32'(rnd()), 20'(rnd()), 12'h0};
    s.prp2  = {32'(rnd()), 20'(rnd()), 12'h0};
    s.cdw10 = slba[31:0];
    s.cdw11 = slba[63:32];
    s.cdw12 = {1'b0, 1'(rnd()), 14'b0, 16'(nlb)};
    s.cdw13 = rnd();
    s.cdw14 = rnd();
    s.cdw15 = rnd();
    s.mptr  = {32'(rnd()), 32'(rnd())};
    return s;
  endfunction

  // Writes the SQE into the ring and rings the tail doorbell unless asked not to
  task automatic submit(int q, sqe_t s, bit ring_now = 1'b1);
    // A full ring is rung first so that it can drain
    if (ring_distance(sq_taken_idx[q], sq_tail_m[q], sq_entries[q]) >= sq_entries[q] - 1) begin
      ring(q, int'(sq_tail_m[q]));
    end
    while (ring_distance(
        sq_taken_idx[q], sq_tail_m[q], sq_entries[q]
    ) >= sq_entries[q] - 1) begin
      @(posedge clk);
    end
    host_mem[(sq_base(q)>>6)+longint'(sq_tail_m[q])] = line_t'(s);
    sq_pending[q].push_back(s);
    sq_tail_m[q] = (sq_tail_m[q] + 1) % sq_entries[q];
    if (ring_now) ring(q, int'(sq_tail_m[q]));
  endtask

  function automatic sqe_t random_good_sqe(int ns);
    int   op;
    int   nlb;
    sqe_t s;
    op  = rnd_range(0, 9);
    nlb = (ns_cfg[ns].lba_fmt == LbaFmt4k) ? rnd_range(0, 3) : rnd_range(0, 31);
    case (op)
      0: s = make_sqe(8'h00, 32'(ns + 1), 0, 0);
      1, 2, 3, 4: s = make_sqe(8'h01, 32'(ns + 1), longint'(rnd_range(0, 1000)), nlb);
      5, 6, 7: s = make_sqe(8'h02, 32'(ns + 1), longint'(rnd_range(0, 1000)), nlb);
      8: s = make_sqe(8'h08, 32'(ns + 1), longint'(rnd_range(0, 1000)), nlb);
      default: begin
        s = make_sqe(8'h09, 32'(ns + 1), 0, 0);
        s.cdw10 = 32'(rnd_range(0, 255));
        s.cdw11 = 32'(rnd() & 32'h7);
      end
    endcase
    return s;
  endfunction

  // DPTR as SGL1: address, length, random reserved bytes and the identifier
  function automatic sqe_t with_sgl1(sqe_t s, logic [1:0] psdt, logic [3:0] desc_type,
                                     logic [3:0] subtype, longint unsigned address,
                                     longint unsigned length);
    s.psdt = psdt;
    s.prp1 = address;
    s.prp2 = {desc_type, subtype, 24'(rnd()), 32'(length)};
    return s;
  endfunction

  function automatic longint unsigned random_sgl_address(int unsigned align);
    return {32'(rnd()), 32'(rnd())} & ~(longint'(align) - 1);
  endfunction

  // SGL1 drawn around the edges of the descriptor rules
  function automatic sqe_t random_sgl1(sqe_t s, int ns);
    longint unsigned xfer;
    longint unsigned address;
    longint unsigned length;
    logic [3:0] desc_type;
    logic [3:0] subtype;
    xfer = model_xfer_bytes(s, ns_cfg[ns]);
    address = random_sgl_address(8);
    desc_type = 4'(rnd_range(0, 3));
    subtype = chance(5) ? 4'(rnd_range(1, 15)) : 4'h0;
    case (rnd_range(
        0, 9
    ))
      0: length = xfer;
      1: length = xfer + 4 * longint'(rnd_range(1, 1000));
      2: length = xfer - 4;
      3: length = 0;
      4: length = 64'hFFFF_FFFC;
      5: length = 16 * longint'(rnd_range(1, 300));
      6: length = longint'(rnd());
      7: begin
        address = address + longint'(rnd_range(1, 7));
        length  = xfer;
      end
      8: length = xfer + longint'(rnd_range(1, 3));
      default: begin
        desc_type = 4'(rnd());
        length = xfer;
      end
    endcase
    return with_sgl1(s, 2'(rnd_range(1, 2)), desc_type, subtype, address, length);
  endfunction

  function automatic sqe_t random_sqe(int ns, int error_pct);
    sqe_t s;
    s = random_good_sqe(ns);
    if (Sgl != 0 && chance(40)) s = random_sgl1(s, ns);
    if (chance(error_pct)) begin
      case (rnd_range(
          0, 6
      ))
        0: s.opcode = 8'h05;
        1: s.nsid = 0;
        2: s.nsid = 32'(NumNs + 1 + rnd_range(0, 100));
        3: s.psdt = 2'(rnd_range(1, 3));
        4: s.fuse = 2'(rnd_range(1, 2));
        5: begin
          s.opcode = 8'h01;
          s.cdw10  = 32'(ns_cfg[ns].size_lbas);
          s.cdw11  = 0;
        end
        default: begin
          s.opcode = 8'h02;
          s.cdw12[15:0] = 16'hFFF0;
          s.cdw10 = 0;
          s.cdw11 = 0;
        end
      endcase
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Host memory: AR accept, out-of-order R beats with random latency
  // ---------------------------------------------------------------------------

  typedef struct {
    haxi_id_t id;
    longint unsigned line;
    int beats;
    int sent;
    longint due;
    bit errored;
    int serial;
  } burst_t;

  // Which fetch last read each SQE, and whether that fetch had an error
  int entry_fetch[longint];
  bit fetch_errored[int];
  int fetch_opened[int];
  int fetch_serial = 0;
  int error_opened = 0;

  function automatic longint entry_key(int q, int unsigned index);
    return longint'(q) * 65536 + longint'(index);
  endfunction

  burst_t bursts[$];
  int burst_cap_now;

  function automatic void check_ar(haxi_ar_t ar);
    int q;
    int unsigned ptr;
    int unsigned n;
    int unsigned cap;
    longint unsigned offset;
    offset = ar.addr - BaseRegion;
    q = int'(offset / QueueStride);
    n = int'(ar.len) + 1;
    if (q >= NumQueues || !sq_on[q]) begin
      err($sformatf("AR to an unknown queue, addr %h", ar.addr));
      return;
    end
    if (ar.addr[5:0] != 0) err("AR not on an SQE boundary");
    ptr = int'((ar.addr - sq_base(q)) >> 6);
    cap = (glb_cfg.arb_burst_log2 >= 3) ? 8 : (1 << glb_cfg.arb_burst_log2);
    if (n > cap) err($sformatf("q%0d burst of %0d past the cap %0d", q, n, cap));
    if (ptr + n > sq_entries[q]) err($sformatf("q%0d burst at %0d of %0d wraps", q, ptr, n));
    if (int'(ar.addr[11:0]) + 64 * n > 4096) err($sformatf("q%0d burst crosses a page", q));
    if (ring_distance(
            sq_taken_idx[q], ptr, sq_entries[q]
        ) + n > ring_distance(
            sq_taken_idx[q], sq_tail_m[q], sq_entries[q]
        )) begin
      err($sformatf(
          "q%0d burst at %0d of %0d passes the tail %0d (taken %0d)",
          q,
          ptr,
          n,
          sq_tail_m[q],
          sq_taken_idx[q]
          ));
    end
    ar_log.push_back('{q, ptr, n});
    fetch_serial++;
    fetch_errored[fetch_serial] = 1'b0;
    fetch_opened[fetch_serial]  = 0;
    for (int unsigned i = 0; i < n; i++) entry_fetch[entry_key(q, ptr+i)] = fetch_serial;
    cq_fetched[sq_cqid_m[q]] += n;
    if (check_cq_room && cq_fetched[sq_cqid_m[q]] >
        cq_entries_m[sq_cqid_m[q]] - 1 + cq_consumed_total[sq_cqid_m[q]]) begin
      err($sformatf(
          "CQ %0d: %0d SQEs fetched with %0d entries and %0d consumed",
          sq_cqid_m[q],
          cq_fetched[sq_cqid_m[q]],
          cq_entries_m[sq_cqid_m[q]],
          cq_consumed_total[sq_cqid_m[q]]
          ));
    end
  endfunction

  int r_current;
  bit trace = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_ar_ready <= 1'b0;
      host_r_valid  <= 1'b0;
      r_current = -1;
    end else begin
      if (trace && host_ar_valid && host_ar_ready)
        $display("%0d AR id %0d addr %h len %0d", cycle, host_ar.id, host_ar.addr, host_ar.len);
      if (trace && host_r_valid && host_r_ready)
        $display("%0d R id %0d last %0d", cycle, host_r.id, host_r.last);
      if (host_ar_valid && host_ar_ready) begin
        burst_t b;
        check_ar(host_ar);
        b.id = host_ar.id;
        b.line = host_ar.addr >> 6;
        b.beats = int'(host_ar.len) + 1;
        b.sent = 0;
        b.errored = 1'b0;
        b.serial = fetch_serial;
        b.due = cycle + longint'(rnd_range(latency_min, latency_max));
        bursts.push_back(b);
        last_activity = cycle;
      end
      host_ar_ready <= chance(ar_ready_pct);

      if (host_r_valid && host_r_ready) begin
        burst_t done;
        done = bursts[r_current];
        done.sent = done.sent + 1;
        if (done.sent == done.beats) bursts.delete(r_current);
        else bursts[r_current] = done;
        host_r_valid <= 1'b0;
        r_current = -1;
        last_activity = cycle;
      end
      if (r_current < 0 && chance(r_valid_pct)) begin
        int ready_list[$];
        ready_list.delete();
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].due <= cycle) ready_list.push_back(i);
        end
        if (ready_list.size() != 0) begin
          longint unsigned line;
          r_current = ready_list[rnd()%ready_list.size()];
          line = bursts[r_current].line + longint'(bursts[r_current].sent);
          host_r_valid <= 1'b1;
          host_r.id <= bursts[r_current].id;
          host_r.data <= host_mem.exists(line) ? host_mem[line] : '0;
          host_r.last <= bursts[r_current].sent + 1 == bursts[r_current].beats;
          host_r.resp <= 2'b00;
          if (error_lines.exists(line)) begin
            host_r.resp <= 2'b10;
            error_lines.delete(line);
            // No SQE of a burst with an error may be opened, before or after it
            if (fetch_opened[bursts[r_current].serial] != 0) begin
              err($sformatf(
                  "SQE of fetch %0d opened although the fetch had an error",
                  bursts[r_current].serial
                  ));
            end
            fetch_errored[bursts[r_current].serial] = 1'b1;
            if (!bursts[r_current].errored) begin
              burst_t marked;
              marked = bursts[r_current];
              marked.errored = 1'b1;
              bursts[r_current] = marked;
              first_errors++;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion side: cmd_open, admin SQEs, slot frees and CQ consumption
  // ---------------------------------------------------------------------------

  task automatic schedule_free(int slot);
    free_t f;
    f.slot = slot;
    f.sqid = slot_sqid[slot];
    f.cqid = slot_cqid[slot];
    f.due  = cycle + longint'(rnd_range(1, free_delay_max));
    pending_frees.push_back(f);
  endtask

  function automatic void check_open(cmd_open_t o);
    int q;
    sqe_t s;
    status_t st;
    q = int'(o.sqid);
    open_count++;
    if (q >= NumQueues || sq_pending[q].size() == 0) begin
      err($sformatf("cmd_open for q%0d with nothing submitted", q));
      return;
    end
    s  = sq_pending[q].pop_front();
    st = model_status(q, s);
    if (o.cid != s.cid) err($sformatf("q%0d cmd_open cid %h, expected %h", q, o.cid, s.cid));
    if (int'(o.cqid) != sq_cqid_m[q]) err($sformatf("q%0d cmd_open cqid %0d", q, o.cqid));
    if (o.admin != (q == 0)) err($sformatf("q%0d cmd_open admin flag %0d", q, o.admin));
    if (o.status != st)
      err($sformatf("q%0d cid %h status %h, expected %h", q, o.cid, o.status, st));
    if (o.immediate != (q != 0 && st != StsSuccess)) err($sformatf("q%0d immediate flag wrong", q));
    if (slot_busy[o.slot]) err($sformatf("slot %0d handed out twice", o.slot));
    if (entry_fetch.exists(entry_key(q, sq_taken_idx[q]))) begin
      int serial;
      serial = entry_fetch[entry_key(q, sq_taken_idx[q])];
      if (fetch_errored[serial]) begin
        err($sformatf(
            "q%0d entry %0d opened from fetch %0d, which had an error", q, sq_taken_idx[q], serial
            ));
      end
      fetch_opened[serial]++;
    end
    slot_busy[o.slot] = 1'b1;
    slot_sqid[o.slot] = q;
    slot_cqid[o.slot] = sq_cqid_m[q];
    sq_taken_idx[q]   = (sq_taken_idx[q] + 1) % sq_entries[q];
    sq_opened[q]++;
    sq_held_m[q]++;
    if (q == 0) begin
      admin_sqe_t a;
      a.slot = o.slot;
      a.sqe  = s;
      expected_admin.push_back(a);
    end else if (st == StsSuccess) begin
      expected_cmd[model_ns(s)].push_back(model_cmd(q, int'(o.slot), s));
    end
  endfunction

  // The command queue of the next unit takes a command while its namespace has room
  logic cmd_ready_random;

  assign cmd_ready = cmd_ready_random && (!cmd_valid || cmd_ns_ready[cmd.ns]);

  bit dispatch_expected;
  dispatch_t dispatch_model;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_open_ready <= 1'b0;
      cmd_ready_random <= 1'b0;
      admin_sqe_ready <= 1'b0;
      dispatch_expected <= 1'b0;
    end else begin
      if (cmd_open_valid && cmd_open_ready) begin
        check_open(cmd_open);
        if (cmd_open.immediate) schedule_free(int'(cmd_open.slot));
        last_activity = cycle;
      end
      cmd_open_ready <= chance(open_ready_pct);

      // Dispatch pulse follows each command by one cycle
      if (dispatch_valid != dispatch_expected)
        err($sformatf("dispatch pulse %0d, expected %0d", dispatch_valid, dispatch_expected));
      else if (dispatch_valid && dispatch != dispatch_model) begin
        err($sformatf(
            "dispatch {ns %0d, bytes %0d}, expected {ns %0d, bytes %0d}",
            dispatch.ns,
            dispatch.bytes,
            dispatch_model.ns,
            dispatch_model.bytes
            ));
      end
      if (dispatch_valid && measuring) dispatched_bytes[dispatch.ns] += dispatch.bytes;
      dispatch_expected <= 1'b0;

      if (cmd_valid && cmd_ready) begin
        int   ns;
        cmd_t e;
        cmd_count++;
        ns = int'(cmd.ns);
        if (expected_cmd[ns].size() == 0) err($sformatf("unexpected cmd on ns %0d", ns));
        else begin
          e = expected_cmd[ns].pop_front();
          if (cmd != e) err($sformatf("cmd mismatch on ns %0d: got %p expected %p", ns, cmd, e));
        end
        dispatch_expected <= 1'b1;
        dispatch_model.ns <= cmd.ns;
        dispatch_model.bytes <= model_bytes(cmd);
        schedule_free(int'(cmd.slot));
        last_activity = cycle;
      end
      cmd_ready_random <= chance(cmd_ready_pct);

      // The dispatcher picks a namespace only while both of its bits are set
      if (u_dut.u_handoff.u_dispatch.pop_valid && !(ns_eligible[u_dut.u_handoff.u_dispatch.pop_ns] &&
                                          cmd_ns_ready[u_dut.u_handoff.u_dispatch.pop_ns])) begin
        err($sformatf("ns %0d picked while not eligible", u_dut.u_handoff.u_dispatch.pop_ns));
      end

      if (admin_sqe_valid && admin_sqe_ready) begin
        admin_count++;
        if (expected_admin.size() == 0) err("unexpected admin SQE");
        else if (admin_sqe != expected_admin[0]) err("admin SQE mismatch");
        else void'(expected_admin.pop_front());
        schedule_free(int'(admin_sqe.slot));
        last_activity = cycle;
      end
      admin_sqe_ready <= chance(admin_ready_pct);
    end
  end

  always @(posedge clk) begin
    slot_free_valid   <= 1'b0;
    cq_consumed_valid <= 1'b0;
    if (rst_n) begin
      if (!hold_frees) begin
        for (int i = 0; i < pending_frees.size(); i++) begin
          if (pending_frees[i].due <= cycle) begin
            free_t f;
            consume_t c;
            f = pending_frees[i];
            pending_frees.delete(i);
            slot_free_valid <= 1'b1;
            slot_free.slot  <= slot_t'(f.slot);
            slot_free.sqid  <= qid_t'(f.sqid);
            slot_busy[f.slot] = 1'b0;
            sq_held_m[f.sqid]--;
            c.cqid = f.cqid;
            c.due  = cycle + longint'(rnd_range(1, consume_delay_max));
            pending_consumes.push_back(c);
            last_activity = cycle;
            break;
          end
        end
      end
      for (int i = 0; i < pending_consumes.size(); i++) begin
        if (pending_consumes[i].due <= cycle) begin
          consume_backlog[pending_consumes[i].cqid]++;
          pending_consumes.delete(i);
          break;
        end
      end
      if (forced_consumes.size() != 0) begin
        cq_consumed_valid <= 1'b1;
        cq_consumed <= forced_consumes[0];
        cq_consumed_total[forced_consumes[0].cqid] += int'(forced_consumes[0].count);
        void'(forced_consumes.pop_front());
      end else if (!hold_consume) begin
        for (int c = 0; c < NumQueues; c++) begin
          if (consume_backlog[c] != 0) begin
            int n;
            n = int'(rnd_range(1, consume_backlog[c]));
            cq_consumed_valid <= 1'b1;
            cq_consumed.cqid  <= qid_t'(c);
            cq_consumed.count <= qptr_t'(n);
            consume_backlog[c] -= n;
            cq_consumed_total[c] += n;
            break;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (events.fetch_error) fetch_errors++;
      if (events.bad_sq_doorbell) bad_doorbells++;
      if (events.cqe_error || events.dram_error || events.table_full || events.bad_cq_doorbell) begin
        err("event that the unit does not own");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  task automatic wait_quiet(int quiet = 150);
    last_activity = cycle;
    while (cycle - last_activity < quiet || table_queue.size() != 0 ||
           doorbell_queue.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Everything fetched, in order, with model heads and counts
  task automatic check_heads();
    for (int q = 0; q < NumQueues; q++) begin
      if (sq_on[q] && int'(sq_head[q]) != sq_taken_idx[q]) begin
        err($sformatf("q%0d head %0d, expected %0d", q, sq_head[q], sq_taken_idx[q]));
      end
    end
  endtask

  task automatic check_count(int q);
    sq_count_qid <= qid_t'(q);
    @(posedge clk);
    @(posedge clk);
    if (int'(sq_count) != sq_held_m[q])
      err($sformatf("q%0d sq_count %0d, expected %0d", q, sq_count, sq_held_m[q]));
  endtask

  task automatic drain_and_finish();
    hold_frees   = 1'b0;
    hold_consume = 1'b0;
    wait_quiet(400);
    for (int q = 0; q < NumQueues; q++) begin
      if (sq_pending[q].size() != 0) begin
        err($sformatf("q%0d has %0d SQEs never fetched", q, sq_pending[q].size()));
      end
    end
    for (int n = 0; n < NumNs; n++) begin
      if (expected_cmd[n].size() != 0)
        err($sformatf("ns %0d has %0d commands never dispatched", n, expected_cmd[n].size()));
    end
    if (expected_admin.size() != 0) err("admin SQEs never delivered");
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_busy[s]) err($sformatf("slot %0d still held", s));
    end
    check_heads();
    for (int q = 0; q < 20; q++) if (sq_on[q]) check_count(q);
    if (!slots_idle) err("slots_idle low with nothing held");
    $display("opened %0d, dispatched %0d, admin %0d, fetch errors %0d, bad doorbells %0d",
             open_count, cmd_count, admin_count, fetch_errors, bad_doorbells);
  endtask

  function automatic void default_config();
    glb_cfg = '0;
    glb_cfg.enable = 1'b1;
    glb_cfg.arb_mode = ArbRoundRobin;
    glb_cfg.arb_burst_log2 = 3'd3;
    glb_cfg.wrr_high = 8'd4;
    glb_cfg.wrr_medium = 8'd2;
    glb_cfg.wrr_low = 8'd1;
    glb_cfg.mdts_log2 = 4'd5;
    glb_cfg.admin_reserve = 10'd4;
    glb_cfg.shared_slots = 10'd512;
    for (int n = 0; n < NumNs; n++) begin
      ns_cfg[n] = '0;
      ns_cfg[n].enabled = n < 8;
      ns_cfg[n].lba_fmt = (n % 2 == 0) ? LbaFmt4k : LbaFmt512;
      ns_cfg[n].domain = dom_t'(n % 16);
      ns_cfg[n].dedup = n % 3 == 0;
      ns_cfg[n].verify = n % 5 == 0;
      ns_cfg[n].const_time = n % 7 == 0;
      ns_cfg[n].size_lbas = 48'd100_000;
      ns_cfg[n].slot_floor = 10'd16;
      ns_cfg[n].slot_cap = 10'd256;
      ns_cfg[n].dispatch_weight = 8'd1;
    end
    cmd_ns_ready = '1;
    ns_eligible  = '1;
  endfunction

  // Expected burst sequence for one queue at rest, from the fetch rules
  task automatic expect_bursts(int q, int unsigned from, int unsigned to, int log2_cap);
    int unsigned ptr;
    int unsigned cap;
    cap = (log2_cap >= 3) ? 8 : (1 << log2_cap);
    ptr = from;
    while (ptr != to) begin
      int unsigned n;
      int unsigned avail;
      int unsigned page;
      avail = (to >= ptr) ? to - ptr : sq_entries[q] - ptr;
      page = 64 - (ptr % 64);
      n = cap;
      if (avail < n) n = avail;
      if (page < n) n = page;
      if (ar_log.size() == 0) begin
        err($sformatf("q%0d: missing burst at %0d", q, ptr));
        return;
      end
      if (ar_log[0].q != q || ar_log[0].ptr != ptr || ar_log[0].count != n) begin
        err($sformatf(
            "burst q%0d at %0d of %0d, expected q%0d at %0d of %0d",
            ar_log[0].q,
            ar_log[0].ptr,
            ar_log[0].count,
            q,
            ptr,
            n
            ));
      end
      void'(ar_log.pop_front());
      ptr = (ptr + n) % sq_entries[q];
    end
    if (ar_log.size() != 0) err($sformatf("%0d bursts more than expected", ar_log.size()));
  endtask

  task automatic submit_count(int q, int count, int ns, int error_pct = 0, bit ring_now = 1'b1);
    for (int i = 0; i < count; i++) submit(q, random_sqe(ns, error_pct), ring_now);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_rr_fair();
    int last_io;
    glb_cfg.arb_burst_log2 = 0;
    setup_cq(0, 64);
    setup_cq(1, 1024);
    setup_sq(0, 64, 0, 0);
    for (int q = 1; q <= 12; q++) setup_sq(q, 256, 1, 0);
    wait_quiet(20);
    last_io = 0;
    for (int round = 0; round < 40; round++) begin
      int chosen[$];
      int order[$];
      bit with_admin;
      glb_cfg.stop_fetch = 1'b1;
      wait_cycles(4);
      for (int q = 1; q <= 12; q++) if (chance(60)) chosen.push_back(q);
      chosen.shuffle();
      with_admin = chance(40);
      if (with_admin) submit(0, make_sqe(8'h06, 0, 0, 0));
      foreach (chosen[i]) submit(chosen[i], random_sqe(0, 0));
      wait_quiet(20);
      if (ar_log.size() != 0) err("fetch while stopped");
      glb_cfg.stop_fetch = 1'b0;
      wait_quiet(60);
      // Admin first, then I/O queues in circular order after the last grant
      if (with_admin) begin
        if (ar_log.size() == 0 || ar_log[0].q != 0)
          err($sformatf("round %0d: admin not first", round));
        else void'(ar_log.pop_front());
      end
      for (int step = 1; step <= 12; step++) begin
        int q;
        q = (last_io + step - 1) % 12 + 1;
        foreach (chosen[i]) if (chosen[i] == q) order.push_back(q);
      end
      if (ar_log.size() != order.size()) begin
        err($sformatf("round %0d: %0d bursts, expected %0d", round, ar_log.size(), order.size()));
      end
      foreach (order[i]) begin
        if (i < ar_log.size() && ar_log[i].q != order[i]) begin
          err($sformatf(
              "round %0d: grant %0d went to q%0d, expected q%0d", round, i, ar_log[i].q, order[i]));
        end
      end
      if (order.size() != 0) last_io = order[order.size()-1];
      ar_log.delete();
    end
    // Saturated load, watched by the bounded-wait assertion
    glb_cfg.arb_burst_log2 = 3;
    for (int i = 0; i < 40; i++) for (int q = 1; q <= 12; q++) submit(q, random_sqe(q % 8, 0));
    wait_quiet();
    ar_log.delete();
  endtask

  task automatic test_wrr();
    int unsigned fetched[4];
    int last_urgent;
    int queues;
    glb_cfg.arb_mode = ArbWeighted;
    glb_cfg.arb_burst_log2 = 0;
    glb_cfg.wrr_high = 8'd4;
    glb_cfg.wrr_medium = 8'd2;
    glb_cfg.wrr_low = 8'd0;
    setup_cq(0, 64);
    setup_cq(1, 4096);
    setup_sq(0, 64, 0, 0);
    // Queues 1 to 8 are urgent, then 20 each of high, medium and low
    queues = 68;
    for (int q = 1; q <= queues; q++) setup_sq(q, 256, 1, (q <= 8) ? 0 : 1 + (q - 9) / 20);
    wait_quiet(20);

    // Admin, then every urgent queue in circular order, then the rest
    last_urgent = 0;
    for (int round = 0; round < 20; round++) begin
      int chosen[$];
      int order[$];
      bit with_admin;
      int others;
      glb_cfg.stop_fetch = 1'b1;
      wait_cycles(4);
      for (int q = 1; q <= 20; q++) if (chance(50)) chosen.push_back(q);
      chosen.shuffle();
      with_admin = chance(40);
      if (with_admin) submit(0, make_sqe(8'h06, 0, 0, 0));
      foreach (chosen[i]) submit(chosen[i], random_sqe(0, 0));
      wait_quiet(20);
      glb_cfg.stop_fetch = 1'b0;
      wait_quiet(60);
      if (with_admin) begin
        if (ar_log.size() == 0 || ar_log[0].q != 0)
          err($sformatf("round %0d: admin not first", round));
        else void'(ar_log.pop_front());
      end
      for (int step = 1; step <= 8; step++) begin
        int q;
        q = (last_urgent + step - 1) % 8 + 1;
        foreach (chosen[i]) if (chosen[i] == q) order.push_back(q);
      end
      others = 0;
      foreach (chosen[i]) if (chosen[i] > 8) others++;
      if (ar_log.size() != order.size() + others)
        err($sformatf(
            "round %0d: %0d bursts, expected %0d", round, ar_log.size(), order.size() + others));
      foreach (order[i]) begin
        if (i < ar_log.size() && ar_log[i].q != order[i]) begin
          err($sformatf(
              "round %0d: urgent grant %0d went to q%0d, expected q%0d",
              round,
              i,
              ar_log[i].q,
              order[i]
              ));
        end
      end
      if (order.size() != 0) last_urgent = order[order.size()-1];
      ar_log.delete();
    end

    // Saturated high, medium and low classes share 4:2:1 (low weight 0 counts as 1)
    glb_cfg.stop_fetch = 1'b1;
    wait_cycles(4);
    for (int i = 0; i < 70; i++) for (int q = 9; q <= queues; q++) submit(q, random_sqe(0, 0));
    wait_quiet(20);
    glb_cfg.stop_fetch = 1'b0;
    wait_quiet();
    fetched = '{0, 0, 0, 0};
    for (int i = 0; i < 1400; i++) fetched[1+(ar_log[i].q-9)/20]++;
    $display("wrr shares of the first 1400 grants: high %0d medium %0d low %0d", fetched[1],
             fetched[2], fetched[3]);
    if (fetched[1] < 760 || fetched[1] > 840 || fetched[2] < 380 || fetched[2] > 420 ||
        fetched[3] < 180 || fetched[3] > 220) begin
      err($sformatf(
          "weighted shares %0d:%0d:%0d, expected 800:400:200 within 5%%",
          fetched[1],
          fetched[2],
          fetched[3]
          ));
    end
    ar_log.delete();
  endtask

  // Submits count SQEs behind one doorbell and checks the bursts they take
  task automatic burst_step(int count, int log2_cap);
    int unsigned from;
    glb_cfg.arb_burst_log2 = 3'(log2_cap);
    from = sq_tail_m[1];
    submit_count(1, count, 0, 0, 1'b0);
    ring(1, int'(sq_tail_m[1]));
    wait_quiet();
    expect_bursts(1, from, sq_tail_m[1], log2_cap);
  endtask

  task automatic test_burst();
    setup_cq(1, 1024);
    setup_sq(1, 128, 1, 0);
    cmd_ready_pct = 100;
    wait_quiet(20);
    burst_step(3, 3);
    burst_step(67, 3);
    burst_step(63, 3);
    burst_step(7, 1);
    burst_step(2, 0);
    burst_step(16, 7);
    glb_cfg.arb_burst_log2 = 2;
    for (int i = 0; i < 300; i++) begin
      submit_count(1, rnd_range(1, 11), 0, 0, 1'b0);
      ring(1, int'(sq_tail_m[1]));
      wait_cycles(rnd_range(0, 30));
    end
    wait_quiet();
    ar_log.delete();
  endtask

  task automatic test_checks();
    sqe_t s;
    setup_cq(1, 1024);
    setup_sq(1, 256, 1, 0);
    setup_cq(0, 32);
    setup_sq(0, 32, 0, 0);
    ns_cfg[3].enabled   = 1'b0;
    ns_cfg[1].size_lbas = 48'd4096;
    glb_cfg.mdts_log2   = 4'd1;
    wait_quiet(20);
    submit(1, make_sqe(8'h05, 1, 0, 0));
    submit(1, make_sqe(8'h81, 1, 0, 0));
    submit(1, make_sqe(8'h01, 0, 0, 0));
    submit(1, make_sqe(8'h01, NumNs + 1, 0, 0));
    submit(1, make_sqe(8'h02, 4, 0, 0));
    submit(1, make_sqe(8'h00, 32'hFFFF_FFFE, 0, 0));
    s = make_sqe(8'h01, 1, 0, 0);
    s.psdt = 2'd1;
    submit(1, s);
    s = make_sqe(8'h02, 1, 0, 0);
    s.fuse = 2'd1;
    submit(1, s);
    // ns 1 holds 4096 LBAs of 512 bytes, MDTS is 8 KiB
    submit(1, make_sqe(8'h02, 2, 4095, 0));
    submit(1, make_sqe(8'h02, 2, 4096, 0));
    submit(1, make_sqe(8'h01, 2, 4080, 15));
    submit(1, make_sqe(8'h01, 2, 4080, 16));
    submit(1, make_sqe(8'h08, 2, 4000, 95));
    submit(1, make_sqe(8'h08, 2, 4000, 96));
    submit(1, make_sqe(8'h08, 2, 0, 1000));
    submit(1, make_sqe(8'h02, 2, 64'hFFFF_FFFF_FFFF_FFFF, 0));
    submit(1, make_sqe(8'h02, 1, 10, 1));
    submit(1, make_sqe(8'h02, 1, 10, 2));
    submit(1, make_sqe(8'h09, 1, 0, 0));
    submit(1, make_sqe(8'h00, 32'hFFFF_FFFF, 0, 0));
    submit(1, make_sqe(8'h00, 5, 0, 0));
    s = make_sqe(8'h09, 3, 0, 0);
    s.cdw10 = 32'h0000_0017;
    s.cdw11 = 32'h0000_0004;
    submit(1, s);
    s = make_sqe(8'h01, 7, 100, 3);
    s.cdw12[30] = 1'b1;
    submit(1, s);
    submit(0, make_sqe(8'h06, 0, 0, 0));
    s = make_sqe(8'h18, 32'h1234, 0, 0);
    s.psdt = 2'd3;
    submit(0, s);
    wait_quiet();
    for (int i = 0; i < 400; i++) submit(1, random_sqe(rnd_range(0, 8), 40));
    wait_quiet();
    ar_log.delete();
  endtask

  // Submits an SQE built to meet one rule. The status named is the one with
  // SGL support; without it every PSDT but 00b fails as an invalid field
  // once opcode and namespace pass. The model must agree with the case, so a
  // case that misses its rule is reported.
  int case_count = 0;

  task automatic submit_case(int q, sqe_t s, status_t intended);
    status_t expected;
    status_t modelled;
    expected = intended;
    if (Sgl == 0 && s.psdt != 0 && q != 0 &&
        !(intended inside {StsInvalidOpcode, StsInvalidNamespace, StsNamespaceNotReady})) begin
      expected = StsInvalidField;
    end
    modelled = model_status(q, s);
    if (modelled != expected) begin
      err($sformatf(
          "case %0d: model gives %h, the case was built for %h", case_count, modelled, expected));
    end
    case_count++;
    submit(q, s);
  endtask

  function automatic sqe_t data_sqe(logic [7:0] opcode, int ns);
    sqe_t s;
    int   nlb;
    nlb = (ns_cfg[ns].lba_fmt == LbaFmt4k) ? rnd_range(0, 7) : rnd_range(0, 63);
    s   = make_sqe(opcode, 32'(ns + 1), longint'(rnd_range(0, 1000)), nlb);
    if (opcode == 8'h09) begin
      s.cdw10 = 32'(rnd_range(0, 255));
      s.cdw11 = 32'h4;
    end
    return s;
  endfunction

  // Every PSDT with every opcode, SGL1 a Data Block of exactly the transfer
  task automatic test_psdt();
    logic [7:0] opcodes[6] = '{8'h00, 8'h01, 8'h02, 8'h08, 8'h09, 8'h05};
    sqe_t s;
    setup_cq(0, 32);
    setup_sq(0, 32, 0, 0);
    setup_cq(1, 1024);
    setup_sq(1, 256, 1, 0);
    wait_quiet(20);
    for (int ns = 0; ns < 2; ns++) begin
      foreach (opcodes[i]) begin
        for (int psdt = 0; psdt < 4; psdt++) begin
          status_t intended;
          s = data_sqe(opcodes[i], ns);
          if (psdt != 0) begin
            s = with_sgl1(
                s,
                2'(psdt),
                SglDataBlock,
                SglSubAddress,
                random_sgl_address(
                    4
                ),
                model_xfer_bytes(
                    s, ns_cfg[ns])
            );
          end
          intended = StsSuccess;
          if (opcodes[i] == 8'h05) intended = StsInvalidOpcode;
          else if (psdt == 3) intended = StsInvalidField;
          submit_case(1, s, intended);
        end
      end
      // Flush and Write Zeroes ignore a DPTR that breaks every SGL1 rule
      foreach (opcodes[i]) begin
        if (opcodes[i] inside {8'h00, 8'h08}) begin
          for (int psdt = 1; psdt < 3; psdt++) begin
            s = data_sqe(opcodes[i], ns);
            s = with_sgl1(s, 2'(psdt), 4'hF, 4'h5, random_sgl_address(1) | 64'h1, 3);
            submit_case(1, s, StsSuccess);
          end
        end
      end
    end
    // Flush of every namespace
    for (int psdt = 0; psdt < 4; psdt++) begin
      s = make_sqe(8'h00, 32'hFFFF_FFFF, 0, 0);
      s.psdt = 2'(psdt);
      submit_case(1, s, (psdt == 3) ? StsInvalidField : StsSuccess);
    end
    // Admin SQEs go to firmware whole, whatever their PSDT
    for (int psdt = 0; psdt < 4; psdt++) begin
      s = make_sqe(8'h06, 0, 0, 0);
      s.psdt = 2'(psdt);
      submit(0, s);
    end
    wait_quiet();
    ar_log.delete();
  endtask

  // Each SGL1 rule broken on its own, then two at once to fix the check order
  task automatic test_sgl_errors();
    logic [7:0] opcodes[3] = '{8'h01, 8'h02, 8'h09};
    sqe_t base;
    sqe_t s;
    longint unsigned xfer;
    longint unsigned address;
    logic [1:0] psdt;
    setup_cq(1, 1024);
    setup_sq(1, 256, 1, 0);
    wait_quiet(20);
    for (int ns = 0; ns < 2; ns++) begin
      foreach (opcodes[i]) begin
        base = data_sqe(opcodes[i], ns);
        xfer = model_xfer_bytes(base, ns_cfg[ns]);
        address = random_sgl_address(8);
        psdt = 2'(rnd_range(1, 2));

        // Descriptor type and subtype
        for (int t = 4; t < 16; t++) begin
          submit_case(1, with_sgl1(base, psdt, 4'(t), SglSubAddress, address, xfer),
                      StsSglTypeInvalid);
        end
        for (int t = 0; t < 4; t++) begin
          submit_case(1, with_sgl1(base, psdt, 4'(t), 4'(rnd_range(1, 15)), address, xfer),
                      StsSglTypeInvalid);
        end
        if (opcodes[i] != 8'h02) begin
          submit_case(1, with_sgl1(base, psdt, SglBitBucket, SglSubAddress, address, xfer),
                      StsSglTypeInvalid);
          submit_case(1, with_sgl1(base, psdt, SglBitBucket, SglSubAddress, address, xfer + 2),
                      StsSglTypeInvalid);
        end

        // Granularity of Data Block and Bit Bucket
        for (int k = 1; k < 4; k++) begin
          submit_case(1, with_sgl1(
                      base, psdt, SglDataBlock, SglSubAddress, address + longint'(k), xfer),
                      StsSglGranularity);
          submit_case(1, with_sgl1(
                      base, psdt, SglDataBlock, SglSubAddress, address, xfer + longint'(k)),
                      StsSglGranularity);
          if (opcodes[i] == 8'h02) begin
            submit_case(1, with_sgl1(
                        base, psdt, SglBitBucket, SglSubAddress, address, xfer + longint'(k)),
                        StsSglGranularity);
          end
        end
        submit_case(1, with_sgl1(base, psdt, SglDataBlock, SglSubAddress, address + 2, xfer - 4),
                    StsSglGranularity);

        // Segment and Last Segment address and length
        for (int t = 2; t < 4; t++) begin
          for (int k = 1; k < 8; k++) begin
            submit_case(1, with_sgl1(base, psdt, 4'(t), SglSubAddress, address + longint'(k), 4096),
                        StsInvalidSglSegment);
          end
          submit_case(1, with_sgl1(base, psdt, 4'(t), SglSubAddress, address, 0),
                      StsInvalidSglSegment);
          submit_case(1, with_sgl1(base, psdt, 4'(t), SglSubAddress, address, 8),
                      StsInvalidSglSegment);
          submit_case(1, with_sgl1(base, psdt, 4'(t), SglSubAddress, address, 24),
                      StsInvalidSglSegment);
          submit_case(1, with_sgl1(base, psdt, 4'(t), SglSubAddress, address, 64'hFFFF_FFF8),
                      StsInvalidSglSegment);
        end

        // Data Block or Bit Bucket shorter than the transfer
        submit_case(1, with_sgl1(base, psdt, SglDataBlock, SglSubAddress, address, xfer - 4),
                    StsDataSglLength);
        submit_case(1, with_sgl1(base, psdt, SglDataBlock, SglSubAddress, address, 4),
                    StsDataSglLength);
        submit_case(1, with_sgl1(base, psdt, SglDataBlock, SglSubAddress, address, 0),
                    StsDataSglLength);
        if (opcodes[i] == 8'h02) begin
          submit_case(1, with_sgl1(base, psdt, SglBitBucket, SglSubAddress, address, xfer - 4),
                      StsDataSglLength);
          submit_case(1, with_sgl1(base, psdt, SglBitBucket, SglSubAddress, address, 0),
                      StsDataSglLength);
        end

        // Two rules broken: the earlier check decides
        submit_case(1, with_sgl1(base, psdt, 4'h0, 4'h3, address + 1, xfer - 4), StsSglTypeInvalid);
        submit_case(1, with_sgl1(base, 2'b11, 4'hC, SglSubAddress, address, xfer), StsInvalidField);
        s = with_sgl1(base, psdt, SglDataBlock, SglSubAddress, address, xfer);
        s.fuse = 2'b01;
        submit_case(1, s, StsInvalidField);
        s = with_sgl1(base, psdt, 4'hC, SglSubAddress, address, xfer);
        s.nsid = 0;
        submit_case(1, s, StsInvalidNamespace);
        s.nsid   = 32'(ns + 1);
        s.opcode = 8'h0C;
        submit_case(1, s, StsInvalidOpcode);
        if (opcodes[i] != 8'h09) begin
          s = with_sgl1(base, psdt, 4'hC, SglSubAddress, address, 0);
          s.cdw10 = 32'(ns_cfg[ns].size_lbas);
          s.cdw11 = 0;
          submit_case(1, s, StsLbaOutOfRange);
          // Over MDTS (128 KiB) in either LBA format
          s = with_sgl1(base, psdt, SglDataBlock, SglSubAddress, address, 0);
          s.cdw12[15:0] = 16'd256;
          s.cdw10 = 0;
          s.cdw11 = 0;
          submit_case(1, s, StsInvalidField);
        end
      end
    end
    wait_quiet();
    ar_log.delete();
  endtask

  // SGL1 shapes that pass the command checks
  task automatic test_sgl_shapes();
    logic [7:0] opcodes[3] = '{8'h01, 8'h02, 8'h09};
    sqe_t base;
    longint unsigned xfer;
    longint unsigned address;
    setup_cq(1, 1024);
    setup_sq(1, 256, 1, 0);
    wait_quiet(20);
    for (int ns = 0; ns < 2; ns++) begin
      foreach (opcodes[i]) begin
        for (int psdt = 1; psdt < 3; psdt++) begin
          base = data_sqe(opcodes[i], ns);
          xfer = model_xfer_bytes(base, ns_cfg[ns]);
          address = random_sgl_address(8);
          submit_case(1, with_sgl1(base, 2'(psdt), SglDataBlock, SglSubAddress, address, xfer),
                      StsSuccess);
          submit_case(1, with_sgl1(
                      base, 2'(psdt), SglDataBlock, SglSubAddress, address + 4, xfer + 4),
                      StsSuccess);
          submit_case(1, with_sgl1(
                      base, 2'(psdt), SglDataBlock, SglSubAddress, address, 64'hFFFF_FFFC),
                      StsSuccess);
          for (int t = 2; t < 4; t++) begin
            submit_case(1, with_sgl1(base, 2'(psdt), 4'(t), SglSubAddress, address, 16),
                        StsSuccess);
            submit_case(1, with_sgl1(base, 2'(psdt), 4'(t), SglSubAddress, address, 4096),
                        StsSuccess);
            submit_case(1, with_sgl1(base, 2'(psdt), 4'(t), SglSubAddress, address, 64'hFFFF_FFF0),
                        StsSuccess);
          end
          // A Bit Bucket has no address to check
          if (opcodes[i] == 8'h02) begin
            submit_case(1, with_sgl1(base, 2'(psdt), SglBitBucket, SglSubAddress, address, xfer),
                        StsSuccess);
            submit_case(
                1, with_sgl1(
                base, 2'(psdt), SglBitBucket, SglSubAddress, random_sgl_address(1), xfer + 64),
                StsSuccess);
          end
        end
      end
      // Largest transfers: MDTS for Read and Write, 256 ranges for DSM
      base = data_sqe(8'h02, ns);
      base.cdw12[15:0] = (ns_cfg[ns].lba_fmt == LbaFmt4k) ? 16'd31 : 16'd255;
      xfer = model_xfer_bytes(base, ns_cfg[ns]);
      submit_case(1, with_sgl1(base, 2'b01, SglDataBlock, SglSubAddress, 0, xfer), StsSuccess);
      submit_case(1, with_sgl1(base, 2'b01, SglDataBlock, SglSubAddress, 0, xfer - 4),
                  StsDataSglLength);
      base = data_sqe(8'h09, ns);
      base.cdw10 = 32'd255;
      submit_case(1, with_sgl1(base, 2'b10, SglDataBlock, SglSubAddress, 0, 4096), StsSuccess);
      submit_case(1, with_sgl1(base, 2'b10, SglDataBlock, SglSubAddress, 0, 4092),
                  StsDataSglLength);
    end
    wait_quiet();
    ar_log.delete();
  endtask

  // SGL1 of every kind on many queues and namespaces under backpressure
  task automatic test_sgl_random();
    setup_cq(0, 64);
    setup_sq(0, 64, 0, 0);
    for (int c = 1; c <= 2; c++) setup_cq(c, 256);
    for (int q = 1; q <= 6; q++) setup_sq(q, rnd_range(8, 64), 1 + q % 2, q % 4);
    glb_cfg.mdts_log2 = 4'(rnd_range(0, 6));
    open_ready_pct = 60;
    cmd_ready_pct = 60;
    wait_quiet(20);
    for (int i = 0; i < 1500; i++) begin
      int   q;
      int   ns;
      sqe_t s;
      q  = rnd_range(0, 6);
      ns = rnd_range(0, 8);
      if (q == 0) begin
        submit(0, make_sqe(8'h06, 0, 0, 0));
        continue;
      end
      s = random_sqe(ns, 10);
      if (chance(50)) s = random_sgl1(s, ns);
      submit(q, s);
      if (chance(5)) wait_cycles(rnd_range(0, 20));
    end
    wait_quiet();
    ar_log.delete();
  endtask

  task automatic test_slots();
    int opened_before[4];
    int total;
    setup_cq(0, 64);
    setup_cq(1, 1024);
    setup_sq(0, 64, 0, 0);
    for (int q = 1; q <= 3; q++) setup_sq(q, 64, 1, 0);
    glb_cfg.shared_slots  = 10'd4;
    glb_cfg.admin_reserve = 10'd1;
    for (int n = 0; n < NumNs; n++) begin
      ns_cfg[n].slot_floor = 10'd0;
      ns_cfg[n].slot_cap   = 10'd0;
    end
    ns_cfg[0].slot_floor = 10'd2;
    ns_cfg[0].slot_cap = 10'd3;
    ns_cfg[1].slot_floor = 10'd1;
    ns_cfg[1].slot_cap = 10'd4;
    hold_frees = 1'b1;
    wait_quiet(20);

    // Floor 2 and three shared slots for ns 0
    submit_count(1, 10, 0);
    wait_quiet();
    if (sq_opened[1] != 5) err($sformatf("ns 0 took %0d slots, expected 5", sq_opened[1]));
    // Floor 1 and the last shared slot for ns 1
    submit_count(2, 5, 1);
    wait_quiet();
    if (sq_opened[2] != 2) err($sformatf("ns 1 took %0d slots, expected 2", sq_opened[2]));
    // Admin reserve only, and nothing for an unknown namespace
    for (int i = 0; i < 3; i++) submit(0, make_sqe(8'h06, 0, 0, 0));
    submit(3, make_sqe(8'h01, 0, 0, 0));
    submit(3, make_sqe(8'h01, 0, 0, 0));
    wait_quiet();
    if (sq_opened[0] != 1) err($sformatf("admin took %0d slots, expected 1", sq_opened[0]));
    if (sq_opened[3] != 0)
      err($sformatf("unknown namespace took %0d slots, expected 0", sq_opened[3]));
    check_heads();
    check_count(1);
    check_count(2);
    if (slots_idle) err("slots_idle with I/O slots held");

    // A floor slot of ns 0 comes back: exactly one more ns 0 command
    begin
      free_t keep[$];
      free_t f;
      int found;
      keep  = pending_frees;
      found = -1;
      foreach (keep[i]) if (keep[i].sqid == 1 && found < 0) found = i;
      if (found < 0) err("no ns 0 command to free");
      else begin
        f = keep[found];
        keep.delete(found);
        f.due = cycle;
        pending_frees.delete();
        pending_frees.push_back(f);
        hold_frees = 1'b0;
        while (pending_frees.size() != 0) @(posedge clk);
        hold_frees = 1'b1;
        wait_quiet();
        foreach (keep[i]) pending_frees.push_back(keep[i]);
      end
    end
    if (sq_opened[1] != 6)
      err($sformatf("ns 0 took %0d slots after a floor free, expected 6", sq_opened[1]));
    for (int q = 0; q < 4; q++) opened_before[q] = sq_opened[q];

    // Everything drains once frees flow
    hold_frees = 1'b0;
    wait_quiet();
    total = 0;
    for (int q = 0; q < 4; q++) total += sq_opened[q];
    if (total != 10 + 5 + 3 + 2) err($sformatf("%0d commands opened, expected 20", total));
    for (int i = 0; i < 200; i++) begin
      submit(rnd_range(1, 3), random_sqe(rnd_range(0, 1), 10));
      if (chance(10)) submit(0, make_sqe(8'h02, 0, 0, 0));
    end
    wait_quiet();
    ar_log.delete();
  endtask

  // Lets exactly one held slot of queue q go back, the oldest
  task automatic free_one(int q);
    free_t keep[$];
    free_t f;
    int found;
    keep  = pending_frees;
    found = -1;
    foreach (keep[i]) if (keep[i].sqid == q && found < 0) found = i;
    if (found < 0) begin
      err($sformatf("no slot of q%0d to free", q));
      return;
    end
    f = keep[found];
    keep.delete(found);
    f.due = cycle;
    pending_frees.delete();
    pending_frees.push_back(f);
    hold_frees = 1'b0;
    while (pending_frees.size() != 0) @(posedge clk);
    hold_frees = 1'b1;
    foreach (keep[i]) pending_frees.push_back(keep[i]);
  endtask

  // Namespace 1 has neither slot floor nor shared cap. Its commands complete
  // at once with Namespace Not Ready on a shared slot outside any cap, so the
  // queue moves on. With the shared pool full such a command waits like any
  // other SQE without a slot, and goes as soon as one shared slot is freed.
  task automatic test_not_ready();
    setup_cq(0, 64);
    setup_cq(1, 1024);
    setup_sq(0, 64, 0, 0);
    for (int q = 1; q <= 3; q++) setup_sq(q, 64, 1, 0);
    glb_cfg.shared_slots  = 10'd4;
    glb_cfg.admin_reserve = 10'd1;
    for (int n = 0; n < NumNs; n++) begin
      ns_cfg[n].slot_floor = 10'd0;
      ns_cfg[n].slot_cap   = 10'd0;
    end
    ns_cfg[0].slot_floor = 10'd2;
    ns_cfg[0].slot_cap = 10'd2;
    ns_cfg[2].slot_floor = 10'd1;
    hold_frees = 1'b1;
    wait_quiet(20);

    // Two Not Ready commands between two floor commands, each with a bad
    // field or range as well, which the namespace check outranks
    submit(1, make_sqe(8'h02, 32'd2, 0, 0));
    submit(1, random_sqe(0, 0));
    begin
      sqe_t s;
      s = make_sqe(8'h01, 32'd2, 64'd200_000, 0);
      s.psdt = 2'd1;
      submit(1, s);
    end
    submit(1, random_sqe(0, 0));
    wait_quiet();
    if (sq_opened[1] != 4) err($sformatf("q1 opened %0d, expected 4", sq_opened[1]));
    check_heads();

    // Two more for namespace 0 over its floor fill the shared pool
    submit_count(2, 2, 0);
    wait_quiet();
    if (sq_opened[2] != 2) err($sformatf("q2 opened %0d, expected 2", sq_opened[2]));

    // Pool full: the Not Ready command and the floor command behind it wait
    submit(3, make_sqe(8'h00, 32'd2, 0, 0));
    submit(3, random_sqe(2, 0));
    wait_quiet();
    if (sq_opened[3] != 0) err($sformatf("q3 opened %0d with the pool full", sq_opened[3]));
    check_heads();

    // One shared slot back: the command completes and the queue moves on
    free_one(2);
    wait_quiet();
    if (sq_opened[3] != 2)
      err($sformatf("q3 opened %0d after a shared free, expected 2", sq_opened[3]));
    check_heads();
    check_count(3);

    // An admin command still gets its reserve meanwhile
    submit(0, make_sqe(8'h06, 0, 0, 0));
    wait_quiet();
    if (sq_opened[0] != 1) err("admin command not opened beside a full shared pool");

    hold_frees = 1'b0;
    for (int i = 0; i < 100; i++) begin
      int ns;
      ns = rnd_range(0, 2);
      submit(rnd_range(1, 3), random_sqe(ns, 10));
    end
    wait_quiet();
    ar_log.delete();
  endtask

  task automatic test_cq_reserve();
    setup_cq(5, 4);
    setup_cq(1, 1024);
    setup_sq(1, 64, 5, 0);
    setup_sq(2, 64, 5, 0);
    hold_consume   = 1'b1;
    check_cq_room  = 1'b1;
    free_delay_max = 5;
    wait_quiet(20);
    submit_count(1, 10, 0);
    submit_count(2, 10, 1);
    wait_quiet();
    if (sq_opened[1] + sq_opened[2] != 3) begin
      err($sformatf(
          "%0d commands opened for a CQ of 4 entries, expected 3", sq_opened[1] + sq_opened[2]));
    end
    if (cq_fetched[5] != 3) err($sformatf("%0d SQEs fetched for CQ 5, expected 3", cq_fetched[5]));
    // The host consumes two entries
    while (consume_backlog[5] < 2) @(posedge clk);
    consume_backlog[5] -= 2;
    forced_consumes.push_back('{cqid: 8'd5, count: 16'd2});
    wait_quiet();
    if (sq_opened[1] + sq_opened[2] != 5) begin
      err($sformatf(
          "%0d commands opened after two consumed, expected 5", sq_opened[1] + sq_opened[2]));
    end
    hold_consume = 1'b0;
    wait_quiet();
    for (int i = 0; i < 200; i++) submit(rnd_range(1, 2), random_sqe(0, 0));
    wait_quiet();
    ar_log.delete();
  endtask

  task automatic test_stop();
    setup_cq(1, 1024);
    setup_sq(1, 64, 1, 0);
    setup_sq(2, 64, 1, 0);
    wait_quiet(20);
    glb_cfg.stop_fetch = 1'b1;
    submit_count(1, 5, 0);
    submit_count(2, 5, 0);
    wait_quiet();
    if (ar_log.size() != 0) err("fetch under stop_fetch");
    glb_cfg.stop_fetch = 1'b0;
    wait_quiet();
    if (sq_opened[1] != 5 || sq_opened[2] != 5) err("fetch did not resume");
    glb_cfg.enable = 1'b0;
    submit_count(1, 5, 0);
    wait_quiet();
    if (sq_opened[1] != 5) err("fetch while disabled");
    glb_cfg.enable = 1'b1;
    wait_quiet();
    if (sq_opened[1] != 10) err("fetch did not resume after enable");
    // Per-queue stop
    write_sq_word3(1, 0, 1'b1, 1'b1);
    wait_quiet(20);
    submit_count(1, 6, 0);
    submit_count(2, 6, 0);
    wait_quiet();
    if (sq_opened[1] != 10) err("stopped queue fetched");
    if (sq_opened[2] != 11) err("queue beside a stopped one not fetched");
    write_sq_word3(1, 0, 1'b0, 1'b1);
    wait_quiet();
    if (sq_opened[1] != 16) err("queue did not resume after its stop");
    ar_log.delete();
  endtask

  task automatic test_doorbell();
    setup_cq(1, 1024);
    setup_sq(1, 16, 1, 0);
    wait_quiet(20);
    ring(9, 3);
    ring(1, 16);
    ring(1, 200);
    ring(200, 1);
    wait_quiet();
    if (bad_doorbells != 4) err($sformatf("%0d bad doorbell events, expected 4", bad_doorbells));
    if (ar_log.size() != 0) err("fetch after a bad doorbell");
    submit_count(1, 15, 0);
    wait_quiet();
    if (bad_doorbells != 4) err("good doorbells raised events");
    if (sq_opened[1] != 15) err("queue not fetched after good doorbells");
    // Disable and re-enable resets the pointers
    write_sq_word3(1, 0, 1'b0, 1'b0);
    wait_quiet(20);
    ring(1, 2);
    wait_quiet();
    if (bad_doorbells != 5) err("doorbell to a disabled queue accepted");
    sq_tail_m[1] = 0;
    sq_taken_idx[1] = 0;
    write_sq_word3(1, 0, 1'b0, 1'b1);
    wait_quiet(20);
    submit_count(1, 4, 0);
    wait_quiet();
    if (sq_opened[1] != 19) err("queue not fetched after re-enable");
    ar_log.delete();
  endtask

  task automatic test_fetch_error();
    setup_cq(0, 64);
    setup_cq(1, 1024);
    setup_sq(0, 64, 0, 0);
    for (int q = 1; q <= 3; q++) setup_sq(q, 128, 1, 0);
    wait_quiet(20);
    for (int i = 0; i < 300; i++) begin
      int q;
      q = rnd_range(0, 3);
      if (chance(8)) begin
        error_lines[(sq_base(q)>>6)+longint'(sq_tail_m[q])] = 1'b1;
      end
      if (q == 0) submit(0, make_sqe(8'h06, 0, 0, 0));
      else submit(q, random_sqe(q, 5));
      if (chance(20)) wait_cycles(rnd_range(0, 40));
    end
    wait_quiet();
    // One event per burst, at its first error beat, since no slot is short here
    if (fetch_errors != first_errors)
      err($sformatf("%0d fetch errors, expected %0d", fetch_errors, first_errors));
    ar_log.delete();
  endtask

  task automatic test_drr();
    int weight[4] = '{8, 4, 2, 1};
    longint unsigned total;
    setup_cq(1, 4096);
    for (int q = 1; q <= 4; q++) begin
      setup_cq(q + 1, 1024);
      setup_sq(q, 256, q + 1, 0);
    end
    for (int n = 0; n < 4; n++) begin
      ns_cfg[n].lba_fmt = LbaFmt4k;
      ns_cfg[n].dispatch_weight = 8'(weight[n]);
      ns_cfg[n].slot_floor = 10'd200;
      ns_cfg[n].slot_cap = 10'd0;
    end
    glb_cfg.shared_slots = 10'd0;
    cmd_ready_pct = 25;
    free_delay_max = 20;
    latency_max = 20;
    wait_quiet(20);
    fork
      begin
        for (int i = 0; i < 24000; i++) begin
          for (int q = 1; q <= 4; q++) begin
            if (ring_distance(sq_taken_idx[q], sq_tail_m[q], sq_entries[q]) < 200) begin
              sqe_t s;
              s = make_sqe(chance(50) ? 8'h01 : 8'h02, 32'(q), longint'(rnd_range(0, 1000)), 0);
              submit(q, s);
            end
          end
          @(posedge clk);
          if (i == 2000) measuring = 1'b1;
          if (i == 22000) measuring = 1'b0;
        end
      end
    join
    total = 0;
    for (int n = 0; n < 4; n++) total += dispatched_bytes[n];
    for (int n = 0; n < 4; n++) begin
      real share;
      real expected;
      share = real'(dispatched_bytes[n]) / real'(total);
      expected = real'(weight[n]) / 15.0;
      $display("ns %0d weight %0d: %0d bytes, share %0.4f, expected %0.4f", n, weight[n],
               dispatched_bytes[n], share, expected);
      if (share < expected * 0.95 || share > expected * 1.05) begin
        err($sformatf("ns %0d share %0.4f outside 5%% of %0.4f", n, share, expected));
      end
    end
    ar_log.delete();
  endtask

  // Command buckets with the register and level stages of the QoS unit, so
  // that ns_eligible shows a dispatch pulse three cycles after it
  localparam int BucketNs = 4;
  int bucket_burst[BucketNs] = '{2, 4, 1, 0};
  int bucket_period[BucketNs] = '{64, 128, 32, 0};
  int bucket_level[BucketNs];
  int bucket_lowest[BucketNs];
  int bucket_dry[BucketNs];
  bit bucket_on = 1'b0;
  logic bucket_take_q = 1'b0;
  ns_t bucket_take_ns_q = '0;
  logic [BucketNs-1:0] bucket_eligible = '1;
  longint unsigned bucket_cycle = 0;

  always @(posedge clk) begin
    if (bucket_on) begin
      bucket_cycle++;
      for (int n = 0; n < BucketNs; n++) begin
        int level;
        if (bucket_period[n] == 0) continue;
        level = bucket_level[n];
        if (bucket_cycle % longint'(bucket_period[n]) == 0 && level < bucket_burst[n]) level++;
        if (bucket_take_q && int'(bucket_take_ns_q) == n) level--;
        if (level <= 0 && bucket_level[n] > 0) bucket_dry[n]++;
        if (level < bucket_lowest[n]) bucket_lowest[n] = level;
        bucket_eligible[n] <= bucket_level[n] > 0;
        bucket_level[n] = level;
      end
      bucket_take_q <= dispatch_valid;
      bucket_take_ns_q <= dispatch.ns;
    end
  end

  task automatic test_buckets();
    setup_cq(1, 4096);
    for (int q = 1; q <= BucketNs; q++) begin
      setup_cq(q + 1, 1024);
      setup_sq(q, 256, q + 1, 0);
    end
    for (int n = 0; n < BucketNs; n++) begin
      ns_cfg[n].lba_fmt = LbaFmt4k;
      ns_cfg[n].slot_floor = 10'd200;
      ns_cfg[n].slot_cap = 10'd0;
      bucket_level[n] = bucket_burst[n];
      bucket_lowest[n] = bucket_burst[n];
      bucket_dry[n] = 0;
    end
    glb_cfg.shared_slots = 10'd0;
    cmd_ready_pct = seed % 2 == 0 ? 100 : 60;
    free_delay_max = 20;
    latency_max = 20;
    wait_quiet(20);
    @(negedge clk);
    bucket_on = 1'b1;
    for (int i = 0; i < 12000; i++) begin
      for (int q = 1; q <= BucketNs; q++) begin
        if (ring_distance(sq_taken_idx[q], sq_tail_m[q], sq_entries[q]) < 64) begin
          submit(q, make_sqe(8'h02, 32'(q), longint'(rnd_range(0, 1000)), 0));
        end
      end
      @(negedge clk);
      ns_eligible[BucketNs-1:0] = bucket_eligible;
    end
    bucket_on = 1'b0;
    @(negedge clk);
    ns_eligible = '1;

    // A dispatch goes out only above zero, and the lag lets two more follow
    for (int n = 0; n < BucketNs; n++) begin
      if (bucket_period[n] == 0) continue;
      $display("ns %0d: bucket ran dry %0d times, lowest level %0d", n, bucket_dry[n],
               bucket_lowest[n]);
      if (bucket_dry[n] < 10)
        err($sformatf("ns %0d bucket ran dry only %0d times", n, bucket_dry[n]));
      if (bucket_lowest[n] < -2) begin
        err($sformatf("ns %0d bucket fell to %0d, more than two commands over", n, bucket_lowest[n]
            ));
      end
    end
  endtask

  // Forgets everything the unit held, as its reset does
  task automatic reset_model();
    for (int q = 0; q < NumQueues; q++) begin
      sq_pending[q].delete();
      sq_on[q] = 1'b0;
      sq_tail_m[q] = 0;
      sq_taken_idx[q] = 0;
      sq_held_m[q] = 0;
      cq_fetched[q] = 0;
      cq_consumed_total[q] = 0;
      consume_backlog[q] = 0;
    end
    for (int n = 0; n < NumNs; n++) expected_cmd[n].delete();
    for (int slot = 0; slot < NumSlots; slot++) slot_busy[slot] = 1'b0;
    expected_admin.delete();
    pending_frees.delete();
    pending_consumes.delete();
    forced_consumes.delete();
    bursts.delete();
    error_lines.delete();
    table_queue.delete();
    doorbell_queue.delete();
    ar_log.delete();
  endtask

  task automatic reset_traffic(int queues);
    setup_cq(0, 64);
    setup_sq(0, 64, 0, 0);
    for (int c = 1; c <= 2; c++) setup_cq(c, 32);
    for (int q = 1; q <= queues; q++) setup_sq(q, 32, 1 + q % 2, q % 4);
    wait_quiet(20);
    for (int i = 0; i < 150; i++) begin
      int q;
      q = rnd_range(0, queues);
      if (q == 0) submit(0, make_sqe(8'h06, 0, 0, 0));
      else submit(q, random_sqe(rnd_range(0, 7), 10));
    end
  endtask

  task automatic test_reset();
    int bad_before;
    for (int round = 0; round < 4; round++) begin
      reset_traffic(6);
      wait_cycles(rnd_range(0, 300));
      // Reset in mid-traffic
      @(negedge clk);
      rst_n = 1'b0;
      wait_cycles(rnd_range(1, 4));
      reset_model();
      @(negedge clk);
      rst_n = 1'b1;
      // A doorbell and a table write in the first cycle after reset
      bad_before = bad_doorbells;
      ring(1, 1);
      table_write(TblCq, 7, 2, 32'd7);
      wait_quiet(40);
      if (bad_doorbells != bad_before + 1) err("doorbell right after reset not seen");
      if (ar_log.size() != 0) err("fetch after reset with no queue enabled");
      if (!slots_idle) err("slots_idle low after reset");
    end
    reset_traffic(6);
    wait_quiet();
    if (bad_doorbells != 4) err($sformatf("%0d bad doorbells, expected 4", bad_doorbells));
  endtask

  bit random_done = 1'b0;

  task automatic test_random();
    int queues;
    queues = 16;
    setup_cq(0, 64);
    setup_sq(0, 64, 0, 0);
    for (int c = 1; c <= 4; c++) setup_cq(c, rnd_range(8, 64));
    for (int q = 1; q <= queues; q++)
      setup_sq(q, rnd_range(4, 80), rnd_range(1, 4), rnd_range(0, 3));
    glb_cfg.arb_mode = chance(50) ? ArbWeighted : ArbRoundRobin;
    glb_cfg.arb_burst_log2 = 3'(rnd_range(0, 4));
    glb_cfg.shared_slots = 10'd24;
    glb_cfg.admin_reserve = 10'd2;
    for (int n = 0; n < 8; n++) begin
      ns_cfg[n].slot_floor = 10'(rnd_range(0, 4));
      // Now and then a namespace with neither floor nor cap, whose commands
      // complete at once with Namespace Not Ready
      ns_cfg[n].slot_cap = 10'(rnd_range(0, 12));
      ns_cfg[n].dispatch_weight = 8'(rnd_range(0, 8));
    end
    open_ready_pct = 60;
    cmd_ready_pct  = 50;
    wait_quiet(20);
    // Token buckets and the next unit's queues close namespaces for a while
    fork
      while (!random_done) begin
        @(negedge clk);
        ns_eligible  = ~NumNs'(rnd() & rnd());
        cmd_ns_ready = ~NumNs'(rnd() & rnd());
        repeat (rnd_range(5, 80)) @(negedge clk);
        ns_eligible  = '1;
        cmd_ns_ready = '1;
        repeat (rnd_range(5, 80)) @(negedge clk);
      end
    join_none
    for (int i = 0; i < 3000; i++) begin
      int q;
      q = rnd_range(0, queues);
      if (chance(3)) error_lines[(sq_base(q)>>6)+longint'(sq_tail_m[q])] = 1'b1;
      if (q == 0) submit(0, make_sqe(8'(rnd()), 32'(rnd()), 0, 0));
      else submit(q, random_sqe(rnd_range(0, 9), 10), chance(70));
      if (chance(30)) ring(q, int'(sq_tail_m[q]));
      if (chance(10)) wait_cycles(rnd_range(0, 20));
    end
    for (int q = 0; q <= queues; q++) ring(q, int'(sq_tail_m[q]));
    random_done = 1'b1;
    wait_quiet();
    // The error of a burst is known at its first SQE, so every one raises the event
    if (fetch_errors != first_errors || fetch_errors == 0) begin
      err($sformatf("%0d fetch errors for %0d bursts with an error", fetch_errors, first_errors));
    end
    @(negedge clk);
    ns_eligible  = '1;
    cmd_ns_ready = '1;
    wait_quiet();
    ar_log.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = rng_state ^ (longint'(seed) * 64'hD1B5_4A32_D192_ED03);
    void'(rnd());
    default_config();
    sq_count_qid = '0;
    slot_free_valid = 1'b0;
    cq_consumed_valid = 1'b0;
    slot_free = '0;
    cq_consumed = '0;
    tbl_wr = '0;
    sq_db = '0;
    for (int q = 0; q < NumQueues; q++) begin
      sq_on[q] = 1'b0;
      sq_opened[q] = 0;
      sq_held_m[q] = 0;
      cq_fetched[q] = 0;
      consume_backlog[q] = 0;
      cq_consumed_total[q] = 0;
    end
    for (int n = 0; n < NumNs; n++) dispatched_bytes[n] = 0;
    for (int s = 0; s < NumSlots; s++) slot_busy[s] = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "rr_fair": test_rr_fair();
      "wrr": test_wrr();
      "burst": test_burst();
      "checks": test_checks();
      "psdt": test_psdt();
      "sgl_errors": test_sgl_errors();
      "sgl_shapes": test_sgl_shapes();
      "sgl_random": test_sgl_random();
      "slots": test_slots();
      "cq_reserve": test_cq_reserve();
      "stop": test_stop();
      "doorbell": test_doorbell();
      "fetch_error": test_fetch_error();
      "not_ready": test_not_ready();
      "drr": test_drr();
      "buckets": test_buckets();
      "random": test_random();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain_and_finish();
    wait_cycles(5);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
