// Random legal traffic for the units with formal proofs, under the same checkers
module tb_formal_sva;
  import cbg_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned SmallTags = 3;
  localparam int unsigned LargeTags = 8;
  localparam int unsigned KeyW = 2;
  localparam int unsigned RingDepth = 16;
  localparam int unsigned MaxEntries = 12;
  localparam int unsigned SmallQueues = 5;
  localparam int unsigned FullQueues = 129;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string test_name;
  int seed;
  int mode_arg;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Digest tables, one at the proof's size and one larger
  // ---------------------------------------------------------------------------

  logic            digest_op_valid    [2];
  logic            digest_op_release  [2];
  tag_t            digest_op_tag      [2];
  logic [KeyW-1:0] digest_op_key      [2];
  logic            digest_grant_valid [2];
  logic            digest_grant_ready [2];
  tag_t            digest_grant_tag   [2];
  logic            digest_grant_waited[2];

  for (genvar table_index = 0; table_index < 2; table_index++) begin : g_digest
    localparam int unsigned Tags = (table_index == 0) ? SmallTags : LargeTags;
    localparam int unsigned Keys = (table_index == 0) ? 1 : KeyW;

    cbg_inflight_digest #(
        .NumTags(Tags),
        .KeyW   (Keys)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .op_valid    (digest_op_valid[table_index]),
        .op_release  (digest_op_release[table_index]),
        .op_tag      (digest_op_tag[table_index]),
        .op_key      (digest_op_key[table_index][Keys-1:0]),
        .grant_valid (digest_grant_valid[table_index]),
        .grant_ready (digest_grant_ready[table_index]),
        .grant_tag   (digest_grant_tag[table_index]),
        .grant_waited(digest_grant_waited[table_index])
    );

    cbg_digest_check #(
        .NumTags(Tags),
        .KeyW   (Keys)
    ) u_check (
        .clk        (clk),
        .rst_n      (rst_n),
        .op_valid   (digest_op_valid[table_index]),
        .op_release (digest_op_release[table_index]),
        .op_tag     (digest_op_tag[table_index]),
        .op_key     (digest_op_key[table_index][Keys-1:0]),
        .grant_valid(digest_grant_valid[table_index]),
        .grant_ready(digest_grant_ready[table_index]),
        .grant_tag  (digest_grant_tag[table_index])
    );
  end

  // ---------------------------------------------------------------------------
  // Free ring
  // ---------------------------------------------------------------------------

  dram_addr_t ring_base;
  block_t     ring_entries;
  logic       ring_load_valid;
  block_t     ring_load_head;
  block_t     ring_load_tail;
  block_t     ring_head;
  block_t     ring_tail;
  logic       ring_push_commit;
  block_t     ring_push_block;
  logic       ring_pop_valid;
  block_t     ring_pop_block;
  logic       ring_pop;
  logic       ring_empty;
  logic       ring_fetch_valid;
  logic       ring_fetch_ready;
  dram_addr_t ring_fetch_addr;
  logic       ring_fill_valid;
  block_t     ring_fill_junk;
  line_t      ring_fill_line;

  cbg_map_ring #(
      .Depth(RingDepth)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_base   (ring_base),
      .ring_entries(ring_entries),
      .load_valid  (ring_load_valid),
      .load_head   (ring_load_head),
      .load_tail   (ring_load_tail),
      .head        (ring_head),
      .tail        (ring_tail),
      .push_commit (ring_push_commit),
      .pop_valid   (ring_pop_valid),
      .pop_block   (ring_pop_block),
      .pop         (ring_pop),
      .empty       (ring_empty),
      .fetch_valid (ring_fetch_valid),
      .fetch_ready (ring_fetch_ready),
      .fetch_addr  (ring_fetch_addr),
      .fill_valid  (ring_fill_valid),
      .fill_line   (ring_fill_line)
  );

  cbg_ring_model #(
      .MaxEntries(MaxEntries)
  ) u_ring_model (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_base   (ring_base),
      .ring_entries(ring_entries),
      .load_valid  (ring_load_valid),
      .load_head   (ring_load_head),
      .load_tail   (ring_load_tail),
      .head        (ring_head),
      .tail        (ring_tail),
      .push_commit (ring_push_commit),
      .push_block  (ring_push_block),
      .pop_valid   (ring_pop_valid),
      .pop_block   (ring_pop_block),
      .pop         (ring_pop),
      .empty       (ring_empty),
      .fetch_valid (ring_fetch_valid),
      .fetch_ready (ring_fetch_ready),
      .fetch_addr  (ring_fetch_addr),
      .fill_valid  (ring_fill_valid),
      .fill_junk   (ring_fill_junk),
      .fill_line   (ring_fill_line)
  );

  cbg_ring_held_invariants #(
      .Depth     (RingDepth),
      .MaxEntries(MaxEntries)
  ) u_ring_held (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring_base    (ring_base),
      .ring_entries (ring_entries),
      .head         (u_ring.head),
      .tail         (u_ring.tail),
      .fetch_ptr    (u_ring.fetch_ptr),
      .fetch_busy   (u_ring.fetch_busy),
      .fetch_drop   (u_ring.fetch_drop),
      .pending_first(u_ring.pending_first),
      .pending_count(u_ring.pending_count),
      .unpack_line  (u_ring.unpack_line),
      .unpack_sel   (u_ring.unpack_sel),
      .unpack_left  (u_ring.unpack_left),
      .fifo_mem     (u_ring.fifo_mem),
      .fifo_wr_ptr  (u_ring.fifo_wr_ptr),
      .fifo_rd_ptr  (u_ring.fifo_rd_ptr),
      .fifo_count   (u_ring.fifo_count),
      .mem          (u_ring_model.mem),
      .occupancy    (u_ring_model.occupancy),
      .read_pending (u_ring_model.read_pending),
      .read_addr    (u_ring_model.read_addr)
  );

  // ---------------------------------------------------------------------------
  // SQ arbiters, reduced and full size
  // ---------------------------------------------------------------------------

  logic      [FullQueues-1:0] arb_req;
  sq_prio_e                   arb_prio        [FullQueues];
  arb_mode_e                  arb_mode;
  logic                       arb_enable;
  logic                       arb_charge_valid[         2];
  sq_prio_e                   arb_charge_prio [         2];
  logic      [           3:0] arb_charge_count[         2];
  logic                       arb_grant_valid [         2];
  qid_t                       arb_grant_qid   [         2];

  for (genvar arb_index = 0; arb_index < 2; arb_index++) begin : g_arb
    localparam int unsigned Queues = (arb_index == 0) ? SmallQueues : FullQueues;
    sq_prio_e prio[Queues];

    for (genvar queue = 0; queue < Queues; queue++) begin : g_prio
      assign prio[queue] = arb_prio[queue];
    end

    cbg_sq_arb #(
        .NumQueues (Queues),
        .BurstWidth(4)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .req          (arb_req[Queues-1:0]),
        .prio         (prio),
        .mode         (arb_mode),
        .weight_high  (8'd8),
        .weight_medium(8'd4),
        .weight_low   (8'd2),
        .enable       (arb_enable),
        .charge_valid (arb_charge_valid[arb_index]),
        .charge_prio  (arb_charge_prio[arb_index]),
        .charge_count (arb_charge_count[arb_index]),
        .grant_valid  (arb_grant_valid[arb_index]),
        .grant_qid    (arb_grant_qid[arb_index])
    );

    cbg_arb_check #(
        .NumQueues(Queues)
    ) u_check (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (arb_req[Queues-1:0]),
        .prio       (prio),
        .mode       (arb_mode),
        .enable     (arb_enable),
        .grant_valid(arb_grant_valid[arb_index]),
        .grant_qid  (arb_grant_qid[arb_index])
    );
  end

  // The prefetch waits for a line exactly while the memory has a read to answer
  logic ring_read_check;

  assert property (@(posedge clk) disable iff (!rst_n)
                   ring_read_check |-> u_ring.fetch_busy == u_ring_model.read_pending)
  else $error("ring prefetch waits for a line the memory does not owe");

  // ---------------------------------------------------------------------------
  // Chunk buffer banks
  // ---------------------------------------------------------------------------

  localparam int unsigned BankPorts = CbNumWr + CbNumRd;

  logic                                  bank_wr_valid    [           CbNumWr];
  logic                                  bank_wr_ready    [           CbNumWr];
  cb_wr_req_t                            bank_wr          [           CbNumWr];
  logic                                  bank_rd_valid    [           CbNumRd];
  logic                                  bank_rd_ready    [           CbNumRd];
  cb_rd_req_t                            bank_rd          [           CbNumRd];
  logic                                  bank_rsp_valid   [           CbNumRd];
  cb_rd_rsp_t                            bank_rsp         [           CbNumRd];
  logic       [           BankPorts-1:0] bank_port_valid;
  logic       [           BankPorts-1:0] bank_port_ready;
  logic       [                     1:0] bank_port_bank   [         BankPorts];
  logic       [  CbgCfgLayout.NumNs-1:0] bank_ns_ok;
  logic                                  bank_alloc_ready;
  buf_id_t                               bank_alloc_id;
  logic       [CbgCfgLayout.NumBufs-1:0] bank_nonzero;
  glb_cfg_t                              bank_glb_cfg;
  ns_cfg_t                               bank_ns_cfg      [CbgCfgLayout.NumNs];

  always_comb begin
    bank_glb_cfg = '0;
    for (int ns = 0; ns < int'(CbgCfgLayout.NumNs); ns++) bank_ns_cfg[ns] = '0;
    for (int port = 0; port < int'(CbNumWr); port++) begin
      bank_port_valid[port] = bank_wr_valid[port];
      bank_port_ready[port] = bank_wr_ready[port];
      bank_port_bank[port]  = bank_wr[port].line[1:0];
    end
    for (int port = 0; port < int'(CbNumRd); port++) begin
      bank_port_valid[CbNumWr+port] = bank_rd_valid[port];
      bank_port_ready[CbNumWr+port] = bank_rd_ready[port];
      bank_port_bank[CbNumWr+port]  = bank_rd[port].line[1:0];
    end
  end

  cbg_chunk_buf #(
      .Cfg(CbgCfgLayout)
  ) u_chunk_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .glb_cfg        (bank_glb_cfg),
      .ns_cfg         (bank_ns_cfg),
      .buf_ns_ok      (bank_ns_ok),
      .buf_alloc_valid(1'b0),
      .buf_alloc_ns   ('0),
      .buf_alloc_ready(bank_alloc_ready),
      .buf_alloc_id   (bank_alloc_id),
      .buf_ref_valid  (1'b0),
      .buf_ref        ('0),
      .buf_nonzero    (bank_nonzero),
      .wr_valid       (bank_wr_valid),
      .wr_ready       (bank_wr_ready),
      .wr             (bank_wr),
      .rd_valid       (bank_rd_valid),
      .rd_ready       (bank_rd_ready),
      .rd             (bank_rd),
      .rd_rsp_valid   (bank_rsp_valid),
      .rd_rsp         (bank_rsp)
  );

  cbg_bank_wait_check #(
      .Ports(BankPorts)
  ) u_bank_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_valid(bank_port_valid),
      .port_ready(bank_port_ready),
      .port_bank (bank_port_bank)
  );

  // ---------------------------------------------------------------------------
  // Host AXI mux write order
  // ---------------------------------------------------------------------------

  logic     [1:0] mux_ar_ready;
  logic     [1:0] mux_r_valid;
  haxi_r_t        mux_r;
  logic     [1:0] mux_aw_valid;
  logic     [1:0] mux_aw_ready;
  haxi_aw_t       mux_aw            [2];
  logic     [1:0] mux_w_valid;
  logic     [1:0] mux_w_ready;
  haxi_w_t        mux_w             [2];
  logic     [1:0] mux_b_valid;
  haxi_b_t        mux_b;
  logic           mux_host_ar_valid;
  haxi_ar_t       mux_host_ar;
  logic           mux_host_r_ready;
  logic           mux_host_aw_valid;
  logic           mux_host_aw_ready;
  haxi_aw_t       mux_host_aw;
  logic           mux_host_w_valid;
  logic           mux_host_w_ready;
  haxi_w_t        mux_host_w;
  logic           mux_host_b_ready;
  haxi_ar_t       mux_idle_ar       [2];

  assign mux_idle_ar[0] = '0;
  assign mux_idle_ar[1] = '0;

  cbg_host_axi_mux u_mux (
      .clk            (clk),
      .rst_n          (rst_n),
      .client_ar_valid(2'b00),
      .client_ar_ready(mux_ar_ready),
      .client_ar      (mux_idle_ar),
      .client_r_valid (mux_r_valid),
      .client_r_ready (2'b11),
      .client_r       (mux_r),
      .client_ar_room (),
      .client_aw_valid(mux_aw_valid),
      .client_aw_ready(mux_aw_ready),
      .client_aw      (mux_aw),
      .client_w_valid (mux_w_valid),
      .client_w_ready (mux_w_ready),
      .client_w       (mux_w),
      .client_b_valid (mux_b_valid),
      .client_b_ready (2'b11),
      .client_b       (mux_b),
      .host_ar_valid  (mux_host_ar_valid),
      .host_ar_ready  (1'b1),
      .host_ar        (mux_host_ar),
      .host_r_valid   (1'b0),
      .host_r_ready   (mux_host_r_ready),
      .host_r         ('0),
      .host_aw_valid  (mux_host_aw_valid),
      .host_aw_ready  (mux_host_aw_ready),
      .host_aw        (mux_host_aw),
      .host_w_valid   (mux_host_w_valid),
      .host_w_ready   (mux_host_w_ready),
      .host_w         (mux_host_w),
      .host_b_valid   (1'b0),
      .host_b_ready   (mux_host_b_ready),
      .host_b         ('0)
  );

  cbg_axi_mux_check #(
      .QueueDepth(12)
  ) u_mux_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .client_aw_valid(mux_aw_valid),
      .client_aw_ready(mux_aw_ready),
      .client_aw      (mux_aw),
      .client_w_valid (mux_w_valid),
      .client_w_ready (mux_w_ready),
      .client_w       (mux_w),
      .host_aw_valid  (mux_host_aw_valid),
      .host_aw_ready  (mux_host_aw_ready),
      .host_aw        (mux_host_aw),
      .host_w_valid   (mux_host_w_valid),
      .host_w_ready   (mux_host_w_ready),
      .host_w         (mux_host_w)
  );

  // ---------------------------------------------------------------------------
  // SHA dispatcher
  // ---------------------------------------------------------------------------

  localparam cbg_cfg_t ShaCfg = '{
      NumEngines: 1,
      NumBufs: 16,
      NumTags: 16,
      NumSlots: 16,
      NumQueues: 2,
      NumNs: 8,
      NumDomains: 4,
      CacheBytes: 4096,
      CacheWays: 2,
      NumMshrs: 2,
      HostReads: 2,
      HostReadBeats: 64,
      OverflowEntries: 2,
      MaxBurst: 1,
      AdminSlots: 1,
      DramIdW: 2,
      Sgl: 0,
      NumLz4: 1,
      NumLz4Dec: 1
  };

  logic     sha_req_valid;
  logic     sha_req_ready;
  sha_req_t sha_req;
  logic     sha_job_valid;
  logic     sha_job_ready;
  sha_req_t sha_job;
  logic     sha_pending;
  ns_cfg_t  sha_ns_cfg    [     ShaCfg.NumNs];
  dom_cfg_t sha_dom_cfg   [ShaCfg.NumDomains];

  cbg_sha_dispatch #(
      .Cfg(ShaCfg)
  ) u_sha (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sha_req_valid),
      .req_ready(sha_req_ready),
      .req      (sha_req),
      .job_valid(sha_job_valid),
      .job_ready(sha_job_ready),
      .job      (sha_job),
      .ns_cfg   (sha_ns_cfg),
      .dom_cfg  (sha_dom_cfg),
      .pending  (sha_pending)
  );

  cbg_sha_dispatch_check #(
      .NumNs     (ShaCfg.NumNs),
      .NumDomains(ShaCfg.NumDomains),
      .NumTags   (ShaCfg.NumTags),
      .WaitW     (8)
  ) u_sha_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sha_req_valid),
      .req_ready(sha_req_ready),
      .req      (sha_req),
      .job_valid(sha_job_valid),
      .job_ready(sha_job_ready),
      .job      (sha_job),
      .ns_cfg   (sha_ns_cfg),
      .dom_cfg  (sha_dom_cfg)
  );

  cbg_sha_dispatch_invariants #(
      .NumNs     (ShaCfg.NumNs),
      .NumDomains(ShaCfg.NumDomains),
      .NumTags   (ShaCfg.NumTags),
      .WaitW     (8)
  ) u_sha_invariants (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (sha_ns_cfg),
      .dom_cfg       (sha_dom_cfg),
      .dom_ptr       (u_sha.dom_ptr_q),
      .dom_left      (u_sha.dom_left_q),
      .ns_ptr        (u_sha.ns_ptr_q),
      .ns_left       (u_sha.ns_left_q),
      .count         (u_sha.count_q),
      .ns_waiting    (u_sha.ns_waiting_q),
      .ns_domain     (u_sha.ns_domain_q),
      .head          (u_sha.head_q),
      .tail          (u_sha.tail_q),
      .read_valid    (u_sha.read_valid_q),
      .deliver_valid (u_sha.deliver_valid_q),
      .job_valid     (u_sha.job_valid_q),
      .read_ns       (u_sha.read_ns_q),
      .deliver_ns    (u_sha.deliver_ns_q),
      .read_domain   (u_sha.read_domain_q),
      .deliver_domain(u_sha.deliver_domain_q),
      .read_tag      (u_sha.read_tag_q),
      .deliver_tag   (u_sha.deliver_tag_q),
      .read_follow   (u_sha.read_follow_q),
      .deliver_follow(u_sha.deliver_follow_q),
      .job           (u_sha.job_q),
      .next_mem      (u_sha.u_next_ram.g_flops.memory),
      .next_read     (u_sha.next_tag),
      .buf_mem       (u_sha.u_buf_ram.g_flops.memory),
      .buf_read      (u_sha.buf_data),
      .busy          (u_sha_check.busy),
      .tag_ns        (u_sha_check.tag_ns),
      .tag_buf       (u_sha_check.tag_buf),
      .dom_wait      (u_sha_check.dom_wait),
      .ns_wait       (u_sha_check.ns_wait)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Shadow state of the digest users
  logic [LargeTags-1:0] digest_live[2];
  logic [LargeTags-1:0] digest_owned[2];
  logic [LargeTags-1:0][KeyW-1:0] digest_key[2];
  int digest_grants[2];
  int digest_waited[2];
  int digest_quick_reacquire[2];
  int ring_pops;
  int ring_loads;
  int ring_empty_seen;
  int arb_grants[2];
  logic [KeyW-1:0] last_release_key[2];
  logic last_was_release[2];

  function automatic int pick(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  task automatic drive_digest(input int table_index);
    int tags;
    int keys;
    int choice;
    tags = (table_index == 0) ? SmallTags : LargeTags;
    keys = (table_index == 0) ? 2 : (1 << KeyW);
    digest_op_valid[table_index] = 1'b0;
    digest_op_release[table_index] = 1'b0;
    digest_op_tag[table_index] = '0;
    digest_op_key[table_index] = '0;
    digest_grant_ready[table_index] = pick(10) < 7;
    choice = pick(tags);
    if (pick(4) == 0) return;
    if (digest_owned[table_index][choice] && pick(2) == 0) begin
      digest_op_valid[table_index] = 1'b1;
      digest_op_release[table_index] = 1'b1;
      digest_op_tag[table_index] = tag_t'(choice);
      digest_op_key[table_index] = digest_key[table_index][choice];
    end else if (!digest_live[table_index][choice]) begin
      digest_op_valid[table_index] = 1'b1;
      digest_op_tag[table_index]   = tag_t'(choice);
      digest_op_key[table_index]   = KeyW'(pick(keys));
      if (last_was_release[table_index] && pick(2) == 0) begin
        digest_op_key[table_index] = last_release_key[table_index];
      end
    end
  endtask

  task automatic update_digest(input int table_index);
    if (digest_grant_valid[table_index] && digest_grant_ready[table_index]) begin
      digest_owned[table_index][digest_grant_tag[table_index]] = 1'b1;
      digest_grants[table_index]++;
      if (digest_grant_waited[table_index]) digest_waited[table_index]++;
    end
    if (digest_op_valid[table_index] && !digest_op_release[table_index] && last_was_release[table_index] &&
        digest_op_key[table_index] == last_release_key[table_index]) begin
      digest_quick_reacquire[table_index]++;
    end
    last_was_release[table_index] = digest_op_valid[table_index] && digest_op_release[table_index];
    if (digest_op_valid[table_index]) begin
      if (digest_op_release[table_index]) begin
        digest_live[table_index][digest_op_tag[table_index]] = 1'b0;
        digest_owned[table_index][digest_op_tag[table_index]] = 1'b0;
        last_release_key[table_index] = digest_op_key[table_index];
      end else begin
        digest_live[table_index][digest_op_tag[table_index]] = 1'b1;
        digest_key[table_index][digest_op_tag[table_index]]  = digest_op_key[table_index];
      end
    end
  endtask

  task automatic drive_ring();
    ring_load_valid = 1'b0;
    ring_push_commit = 1'b0;
    ring_pop = 1'b0;
    ring_push_block = {$urandom(), $urandom()};
    ring_fill_junk = {$urandom(), $urandom()};
    ring_load_head = block_t'(pick(int'(ring_entries)));
    ring_load_tail = block_t'(pick(int'(ring_entries)));
    ring_fetch_ready = pick(4) != 0;
    ring_fill_valid = u_ring_model.read_pending && pick(3) == 0;
    if (pick(500) == 0) begin
      ring_load_valid = 1'b1;
    end else begin
      ring_pop = ring_pop_valid && pick(3) != 0;
      ring_push_commit = (u_ring_model.occupancy + 2 <= ring_entries) && pick(2) == 0;
    end
  endtask

  task automatic drive_arb();
    // A granted queue may drop its request while its SQEs are fetched
    if (arb_grant_valid[1] && arb_grant_qid[1] != '0) arb_req[arb_grant_qid[1]] = pick(2) == 0;
    arb_enable = pick(20) != 0;
    arb_req[0] = pick(30) == 0;
    for (int queue = 1; queue < int'(FullQueues); queue++) begin
      if (arb_req[queue] && pick(50) == 0) arb_req[queue] = 1'b0;
      else if (!arb_req[queue] && pick(4) == 0) arb_req[queue] = 1'b1;
    end
    for (int arb_index = 0; arb_index < 2; arb_index++) begin
      arb_charge_valid[arb_index] = arb_grant_valid[arb_index] && arb_grant_qid[arb_index] != '0;
      arb_charge_prio[arb_index]  = arb_prio[arb_grant_qid[arb_index]];
      arb_charge_count[arb_index] = 4'(pick(8) + 1);
    end
  endtask

  task automatic update_arb();
    for (int arb_index = 0; arb_index < 2; arb_index++) begin
      if (arb_grant_valid[arb_index] && arb_grant_qid[arb_index] != '0) arb_grants[arb_index]++;
    end
  endtask

  // Handshakes as seen at the clock edge, for the drivers at the next falling edge
  logic [BankPorts-1:0] bank_fire_q;
  logic [          1:0] mux_aw_fire_q;
  logic [          1:0] mux_w_fire_q;

  always_ff @(posedge clk) begin
    bank_fire_q   <= bank_port_valid & bank_port_ready;
    mux_aw_fire_q <= mux_aw_valid & mux_aw_ready;
    mux_w_fire_q  <= mux_w_valid & mux_w_ready;
  end

  // A request is held until it is taken
  int bank_grants;
  int bank_waits;

  task automatic drive_bank();
    int focus;
    focus = pick(4);
    for (int port = 0; port < int'(BankPorts); port++) begin
      if (bank_fire_q[port]) bank_grants++;
      if (u_bank_check.waited[port] >= 4) bank_waits++;
    end
    for (int port = 0; port < int'(CbNumWr); port++) begin
      if (!bank_wr_valid[port] || bank_fire_q[port]) begin
        bank_wr_valid[port]  = pick(3) != 0;
        bank_wr[port].buf_id = buf_id_t'(pick(int'(CbgCfgLayout.NumBufs)));
        bank_wr[port].line   = line_idx_t'(pick(4) == 0 ? pick(64) : 4 * pick(16) + focus);
        bank_wr[port].data   = {16{$urandom()}};
      end
    end
    for (int port = 0; port < int'(CbNumRd); port++) begin
      if (!bank_rd_valid[port] || bank_fire_q[CbNumWr+port]) begin
        bank_rd_valid[port]  = pick(3) != 0;
        bank_rd[port].buf_id = buf_id_t'(pick(int'(CbgCfgLayout.NumBufs)));
        bank_rd[port].line   = line_idx_t'(pick(4) == 0 ? pick(64) : 4 * pick(16) + focus);
      end
    end
  endtask

  // Each client sends the beats of its own bursts in its own AW order
  int mux_bursts;
  int mux_switches;
  logic [7:0] mux_lens[2][$];
  logic [7:0] mux_beat[2];
  logic mux_last_client;

  task automatic drive_mux();
    for (int client = 0; client < 2; client++) begin
      if (mux_aw_fire_q[client]) mux_lens[client].push_back(mux_aw[client].len);
      if (mux_w_fire_q[client]) begin
        if (mux_w[client].last) begin
          void'(mux_lens[client].pop_front());
          mux_beat[client] = '0;
          mux_bursts++;
          if (client[0] != mux_last_client) mux_switches++;
          mux_last_client = client[0];
        end else begin
          mux_beat[client]++;
        end
      end
    end

    mux_host_aw_ready = pick(3) != 0;
    mux_host_w_ready  = pick(4) != 0;
    for (int client = 0; client < 2; client++) begin
      if (!mux_aw_valid[client] || mux_aw_fire_q[client]) begin
        mux_aw_valid[client] = pick(3) == 0;
        mux_aw[client] = '0;
        mux_aw[client].id = haxi_id_t'(pick(128));
        mux_aw[client].addr = host_addr_t'({$urandom(), $urandom()});
        mux_aw[client].len = 8'(pick(4));
      end
      if (!mux_w_valid[client] || mux_w_fire_q[client]) begin
        mux_w_valid[client] = mux_lens[client].size() != 0 && pick(5) != 0;
        mux_w[client].data = {16{$urandom()}};
        mux_w[client].strb = '1;
        mux_w[client].last = mux_lens[client].size() != 0 && mux_beat[client] == mux_lens[client][0];
      end
    end
  endtask

  // Tags are reused once their job has been taken
  logic [ShaCfg.NumTags-1:0] sha_busy;
  logic sha_push_q;
  logic sha_take_q;
  int sha_jobs;
  int sha_max_wait;

  always_ff @(posedge clk) begin
    sha_push_q <= sha_req_valid && sha_req_ready;
    sha_take_q <= sha_job_valid && sha_job_ready;
  end

  task automatic drive_sha();
    if (sha_push_q) sha_busy[sha_req.tag[3:0]] = 1'b1;
    if (sha_take_q) begin
      sha_busy[sha_job.tag[3:0]] = 1'b0;
      sha_jobs++;
    end
    for (int dom = 0; dom < int'(ShaCfg.NumDomains); dom++) begin
      if (int'(u_sha_check.dom_wait[dom]) > sha_max_wait)
        sha_max_wait = int'(u_sha_check.dom_wait[dom]);
    end

    sha_job_ready = pick(3) != 0;
    sha_req_valid = 1'b0;
    sha_req = '0;
    if (pick(4) != 0) begin
      int tag;
      int ns;
      tag = pick(int'(ShaCfg.NumTags));
      ns  = pick(4) == 0 ? pick(int'(ShaCfg.NumNs)) : pick(3);
      if (!sha_busy[tag]) begin
        sha_req_valid = 1'b1;
        sha_req.tag = tag_t'(tag);
        sha_req.ns = ns_t'(ns);
        sha_req.buf_id = buf_id_t'(pick(256));
        sha_req.domain = sha_ns_cfg[ns].domain;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Namespace dispatcher and back-end scheduler
  // ---------------------------------------------------------------------------

  int dispatch_ns_picks;
  int dispatch_ns_wait;
  int dispatch_backend_picks;
  int dispatch_backend_wait;

  tb_dispatch_traffic u_dispatch_traffic (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ns_enable           (test_name == "ns_dispatch"),
      .backend_enable      (test_name == "backend_dispatch"),
      .ns_picks            (dispatch_ns_picks),
      .ns_longest_wait     (dispatch_ns_wait),
      .backend_picks       (dispatch_backend_picks),
      .backend_longest_wait(dispatch_backend_wait)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "digest";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode_arg)) mode_arg = 0;
    void'($urandom(seed));
    ring_read_check = test_name == "ring_read";

    ring_base = dram_addr_t'(8 * pick(16));
    ring_entries = block_t'(pick(MaxEntries - 3) + 4);
    arb_mode = arb_mode_e'(mode_arg);
    arb_req = '0;
    for (int queue = 0; queue < int'(FullQueues); queue++) arb_prio[queue] = sq_prio_e'(pick(4));
    for (int table_index = 0; table_index < 2; table_index++) begin
      digest_live[table_index] = '0;
      digest_owned[table_index] = '0;
      digest_key[table_index] = '0;
      digest_grants[table_index] = 0;
      digest_waited[table_index] = 0;
      digest_quick_reacquire[table_index] = 0;
      last_was_release[table_index] = 1'b0;
      last_release_key[table_index] = '0;
      arb_grants[table_index] = 0;
      digest_op_valid[table_index] = 1'b0;
      digest_op_release[table_index] = 1'b0;
      digest_op_tag[table_index] = '0;
      digest_op_key[table_index] = '0;
      digest_grant_ready[table_index] = 1'b0;
      arb_charge_valid[table_index] = 1'b0;
      arb_charge_prio[table_index] = PrioHigh;
      arb_charge_count[table_index] = '0;
    end
    ring_load_valid = 1'b0;
    ring_load_head = '0;
    ring_load_tail = '0;
    ring_push_commit = 1'b0;
    ring_push_block = '0;
    ring_pop = 1'b0;
    ring_fetch_ready = 1'b0;
    ring_fill_valid = 1'b0;
    ring_fill_junk = '0;
    arb_enable = 1'b0;
    for (int port = 0; port < int'(CbNumWr); port++) begin
      bank_wr_valid[port] = 1'b0;
      bank_wr[port] = '0;
    end
    for (int port = 0; port < int'(CbNumRd); port++) begin
      bank_rd_valid[port] = 1'b0;
      bank_rd[port] = '0;
    end
    bank_grants = 0;
    bank_waits  = 0;
    for (int ns = 0; ns < int'(ShaCfg.NumNs); ns++) begin
      sha_ns_cfg[ns] = '0;
      sha_ns_cfg[ns].domain = dom_t'(ns % int'(ShaCfg.NumDomains) == 3 ? 0 : ns % int'(ShaCfg.NumDomains));
      sha_ns_cfg[ns].sha_weight = 8'(pick(5));
    end
    for (int dom = 0; dom < int'(ShaCfg.NumDomains); dom++) begin
      sha_dom_cfg[dom] = '0;
      sha_dom_cfg[dom].sha_weight = 8'(pick(5));
    end
    sha_busy = '0;
    sha_req_valid = 1'b0;
    sha_req = '0;
    sha_job_ready = 1'b0;
    sha_jobs = 0;
    sha_max_wait = 0;
    mux_aw_valid = '0;
    mux_w_valid = '0;
    mux_aw[0] = '0;
    mux_aw[1] = '0;
    mux_w[0] = '0;
    mux_w[1] = '0;
    mux_beat[0] = '0;
    mux_beat[1] = '0;
    mux_host_aw_ready = 1'b0;
    mux_host_w_ready = 1'b0;
    mux_bursts = 0;
    mux_switches = 0;
    mux_last_client = 1'b0;
    ring_pops = 0;
    ring_loads = 0;
    ring_empty_seen = 0;

    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    for (int cycle = 0; cycle < int'(Cycles); cycle++) begin
      @(negedge clk);
      case (test_name)
        "digest": begin
          drive_digest(0);
          drive_digest(1);
        end
        "ring", "ring_read": drive_ring();
        "arb": drive_arb();
        "bank": drive_bank();
        "mux": drive_mux();
        "sha": drive_sha();
        "ns_dispatch", "backend_dispatch": ;
        default: $fatal(1, "unknown test %s", test_name);
      endcase
      @(posedge clk);
      case (test_name)
        "digest": begin
          update_digest(0);
          update_digest(1);
        end
        "ring", "ring_read": begin
          if (ring_pop) ring_pops++;
          if (ring_load_valid) ring_loads++;
          if (ring_empty && u_ring_model.occupancy == '0) ring_empty_seen++;
        end
        "bank", "mux", "sha", "ns_dispatch", "backend_dispatch": ;
        default: update_arb();
      endcase
    end

    // Traffic must have reached the cases the properties are about
    case (test_name)
      "digest": begin
        for (int table_index = 0; table_index < 2; table_index++) begin
          $display(
              "digest table %0d: %0d grants, %0d after a wait, %0d acquires right after a release of the key",
              table_index, digest_grants[table_index], digest_waited[table_index],
              digest_quick_reacquire[table_index]);
          if (digest_waited[table_index] == 0 || digest_quick_reacquire[table_index] == 0) begin
            $fatal(1, "digest traffic reached no wait or no acquire after a release");
          end
        end
      end
      "ring", "ring_read": begin
        $display("ring of %0d entries at %0h: %0d pops, %0d loads, empty %0d cycles", ring_entries,
                 ring_base, ring_pops, ring_loads, ring_empty_seen);
        if (ring_pops < 100 || ring_empty_seen == 0) $fatal(1, "ring traffic too thin");
      end
      "bank": begin
        $display("chunk buffer banks: %0d grants, %0d port cycles past 4 refusals", bank_grants,
                 bank_waits);
        if (bank_grants < 1000 || bank_waits == 0) $fatal(1, "bank traffic too thin");
      end
      "ns_dispatch": begin
        $display("namespace dispatcher: %0d picks, longest wait %0d picks", dispatch_ns_picks,
                 dispatch_ns_wait);
        if (dispatch_ns_picks < 1000 || dispatch_ns_wait < 3)
          $fatal(1, "dispatch traffic too thin");
      end
      "backend_dispatch": begin
        $display("back-end scheduler: %0d picks, longest domain wait %0d picks",
                 dispatch_backend_picks, dispatch_backend_wait);
        if (dispatch_backend_picks < 1000 || dispatch_backend_wait < 2) begin
          $fatal(1, "back-end traffic too thin");
        end
      end
      "sha": begin
        $display("SHA dispatcher: %0d jobs, longest domain wait %0d jobs", sha_jobs, sha_max_wait);
        if (sha_jobs < 1000 || sha_max_wait < 2) $fatal(1, "SHA traffic too thin");
      end
      "mux": begin
        $display("host AXI mux: %0d write bursts, %0d changes of client", mux_bursts, mux_switches);
        if (mux_bursts < 100 || mux_switches < 20) $fatal(1, "write traffic too thin");
      end
      default: begin
        $display("arbiters: %0d and %0d I/O grants", arb_grants[0], arb_grants[1]);
        if (arb_grants[0] < 100 || arb_grants[1] < 100) $fatal(1, "arbiter traffic too thin");
      end
    endcase
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (Cycles + 1000));
    $fatal(1, "watchdog expired");
  end

endmodule
