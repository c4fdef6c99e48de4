// cbg_cq_post against models of the host memory, the host's CQ consumer and an interrupt checker
`timescale 1ns / 1ps

module tb_cq_post;
  import cbg_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgFull;
  localparam int NumQueues = Cfg.NumQueues;
  localparam int NumCqUsed = 5;
  localparam int NumSqUsed = 7;
  localparam int SlotPool = 96;
  localparam longint unsigned BaseRegion = 64'h0000_0042_0000_0000;

  // Test knobs
  string test_name;
  int unsigned seed = 0;
  int commands_to_run = 0;
  int b_error_percent = 0;
  int discard_percent = 0;
  int ready_percent = 0;
  int msix_ready_percent = 0;
  int b_delay_max = 0;
  int stall_cq = 0;
  int stall_start = 0;
  int stall_cycles = 0;
  int reset_after = 0;
  bit directed_coalesce = 0;
  bit ready_after_b = 0;
  bit no_coalesce = 0;
  bit b_hold = 0;
  bit share_vectors = 1;
  bit distinct_sizes = 0;
  int ct_percent = 0;
  int hold_slack = 6;
  int stall_limit = 0;

  // Model state shared by the processes below
  bit setup_done = 0;
  bit b_taken = 0;
  int stalled_progress = 0;
  bit stall_full_seen = 0;
  int others_at_full = 0;
  bit cmd_open_ready_seen = 0;
  bit cmd_split_ready_seen = 0;
  bit task_done_ready_seen = 0;
  bit admin_cpl_ready_seen = 0;
  int admin_done_at[int];

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  dom_cfg_t dom_cfg[Cfg.NumDomains];
  logic ct_seed_valid;
  dom_t ct_seed_domain;
  ct_class_e ct_seed_class;
  logic [HeldW-1:0] held_cycles;
  logic ct_early_valid;
  dom_t ct_early_domain;
  logic cq_db_valid;
  doorbell_t cq_db;
  logic tbl_wr_valid;
  tbl_wr_t tbl_wr;
  logic cmd_open_valid;
  logic cmd_open_ready;
  cmd_open_t cmd_open;
  logic cmd_split_valid;
  logic cmd_split_ready;
  cmd_split_t cmd_split;
  logic task_done_valid;
  logic task_done_ready;
  task_done_t task_done;
  logic admin_cpl_valid;
  logic admin_cpl_ready;
  admin_cpl_t admin_cpl;
  qptr_t sq_head[NumQueues];
  logic slot_free_valid;
  slot_free_t slot_free;
  logic cq_consumed_valid;
  cq_consumed_t cq_consumed;
  logic host_aw_valid;
  logic host_aw_ready;
  haxi_aw_t host_aw;
  logic host_w_valid;
  logic host_w_ready;
  haxi_w_t host_w;
  logic host_b_valid;
  logic host_b_ready;
  haxi_b_t host_b;
  logic msix_valid;
  logic msix_ready;
  logic [VectorW-1:0] msix_vector;
  logic cq_idle;
  event_t events;
  stat_t stats;

  cbg_cq_post #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dom_cfg(dom_cfg),
      .ct_seed_valid(ct_seed_valid),
      .ct_seed_domain(ct_seed_domain),
      .ct_seed_class(ct_seed_class),
      .cq_db_valid(cq_db_valid),
      .cq_db(cq_db),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .cmd_open_valid(cmd_open_valid),
      .cmd_open_ready(cmd_open_ready),
      .cmd_open(cmd_open),
      .cmd_split_valid(cmd_split_valid),
      .cmd_split_ready(cmd_split_ready),
      .cmd_split(cmd_split),
      .task_done_valid(task_done_valid),
      .task_done_ready(task_done_ready),
      .task_done(task_done),
      .admin_cpl_valid(admin_cpl_valid),
      .admin_cpl_ready(admin_cpl_ready),
      .admin_cpl(admin_cpl),
      .sq_head(sq_head),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .cq_consumed_valid(cq_consumed_valid),
      .cq_consumed(cq_consumed),
      .host_aw_valid(host_aw_valid),
      .host_aw_ready(host_aw_ready),
      .host_aw(host_aw),
      .host_w_valid(host_w_valid),
      .host_w_ready(host_w_ready),
      .host_w(host_w),
      .host_b_valid(host_b_valid),
      .host_b_ready(host_b_ready),
      .host_b(host_b),
      .msix_valid(msix_valid),
      .msix_ready(msix_ready),
      .msix_vector(msix_vector),
      .cq_idle(cq_idle),
      .events(events),
      .stats(stats),
      .held_cycles(held_cycles),
      .ct_early_valid(ct_early_valid),
      .ct_early_domain(ct_early_domain)
  );

  // ---------------------------------------------------------------------------
  // Queue setup
  // ---------------------------------------------------------------------------

  int cq_ids[NumCqUsed] = '{0, 1, 2, 3, 128};
  int sq_ids[NumSqUsed] = '{0, 1, 2, 3, 4, 5, 128};
  int sq_to_cq[NumSqUsed] = '{0, 1, 1, 2, 3, 3, 128};
  int cq_size[NumQueues] = '{default: 0};
  int cq_irq[NumQueues] = '{default: 0};
  int cq_count[NumQueues] = '{default: 0};
  int cq_time[NumQueues] = '{default: 0};
  int cq_vector[NumQueues] = '{default: 0};
  longint unsigned cq_base[NumQueues];
  bit vector_used[int];

  function automatic bit is_used_cq(int q);
    foreach (cq_ids[i]) if (cq_ids[i] == q) return 1;
    return 0;
  endfunction

  task automatic table_write(int q, int word, logic [31:0] data);
    @(posedge clk);
    #1;
    tbl_wr_valid = 1'b1;
    tbl_wr.table_id = TblCq;
    tbl_wr.index = 8'(q);
    tbl_wr.word = 4'(word);
    tbl_wr.data = data;
    @(posedge clk);
    #1;
    tbl_wr_valid = 1'b0;
  endtask

  task automatic setup_queues();
    foreach (cq_ids[i]) begin
      int q = cq_ids[i];
      cq_size[q]   = distinct_sizes ? 4 + 2 * i : 3 + $urandom_range(0, 9);
      cq_base[q]   = BaseRegion + longint'(q) * 64'h1_0000 + 64'(16 * $urandom_range(0, 3));
      // CQs 1 and 2 share a vector, and CQ 3, without interrupts, shares CQ 0's
      cq_vector[q] = (q * 5 + 1) % 2048;
      if (share_vectors && q == 2) cq_vector[q] = cq_vector[1];
      if (share_vectors && q == 3) cq_vector[q] = cq_vector[0];
      cq_irq[q] = (q == 3) ? 0 : 1;
      if (cq_irq[q] != 0) vector_used[cq_vector[q]] = 1;
      if (directed_coalesce) begin
        cq_count[q] = (i % 2 == 0) ? 3 : 200;
        cq_time[q]  = (i % 2 == 0) ? 0 : 2;
      end else if (no_coalesce) begin
        cq_count[q] = 0;
        cq_time[q]  = 0;
      end else begin
        cq_count[q] = $urandom_range(0, 3);
        cq_time[q]  = ($urandom_range(0, 1) == 1) ? $urandom_range(1, 3) : 0;
      end
      write_cq_words(q);
      table_write(q, 3, cq_word3(q, 1'b1));
    end
  endtask

  function automatic logic [31:0] cq_word3(int q, bit enabled);
    return {8'b0, 8'(cq_time[q]), 8'(cq_count[q]), 6'b0, 1'(cq_irq[q]), enabled};
  endfunction

  task automatic write_cq_words(int q);
    table_write(q, 0, cq_base[q][31:0]);
    table_write(q, 1, cq_base[q][63:32]);
    table_write(q, 2, {5'b0, 11'(cq_vector[q]), 16'(cq_size[q])});
  endtask

  // ---------------------------------------------------------------------------
  // Command model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit active;
    bit opened;
    int sqid;
    int cqid;
    int cid;
    bit admin;
    bit discard;
    status_t status;
    logic [31:0] dw0;
    bit b_done;
    bit cqe_seen;
    int earliest_cqe;
    int last_done;
  } command_t;

  typedef struct {
    int slot;
    int kind;
    int count;
    status_t status;
    bit const_time;
    int domain;
    ct_class_e ct_class;
    int span;
  } result_t;

  command_t commands[Cfg.NumSlots];
  int free_slots[$];
  int outstanding_per_cq[NumQueues] = '{default: 0};
  int next_cid[NumQueues] = '{default: 0};
  int slot_by_key[longint];
  int expected_cqes = 0;
  int seen_cqes = 0;
  int freed_slots = 0;
  int issued_commands = 0;
  int discards = 0;

  cmd_open_t open_queue[$];
  result_t split_pool[$];
  result_t done_pool[$];
  result_t admin_pool[$];

  function automatic longint key_of(int sqid, int cid);
    return longint'(sqid) * 65536 + longint'(cid);
  endfunction

  function automatic status_t random_error();
    case ($urandom_range(
        0, 3
    ))
      0: return StsDataTransferError;
      1: return StsInvalidPrpOffset;
      2: return StsWriteFault;
      default: return StsUnrecoveredRead;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Constant-time model
  // ---------------------------------------------------------------------------

  // Means are kept as 64 times their value, as exponential means of weight 1/64
  longint unsigned ct_mean[Cfg.NumDomains][4];
  int held_expected = 0;
  int held_seen = 0;
  bit ct_directed = 0;

  // Held results the model expects in the store, in arrival order, and early
  // releases not yet seen. An early release changes its entry's hold to the
  // cycles it actually waited and leaves the store at once.
  typedef struct {
    int slot;
    int domain;
    int arrival;
    int hold;
    bit early;
  } held_t;

  held_t held_store[$];
  int slot_releases[int][$];
  int early_expected[Cfg.NumDomains];
  int early_seen[Cfg.NumDomains];
  int early_total = 0;

  function automatic int seed_of(int domain, ct_class_e ct_class);
    case (ct_class)
      CtUnique: return (domain % 3 == 1) ? 800 + domain : 300 + 7 * domain;
      CtDuplicate: return 100 + 3 * domain;
      CtDupWaited: return 500 + 5 * domain;
      default: return 0;
    endcase
  endfunction

  function automatic int model_hold(int domain, ct_class_e ct_class);
    longint unsigned slowest = 0;
    for (int c = 1; c < 4; c++)
    if ((ct_mean[domain][c] >> 6) > slowest) slowest = ct_mean[domain][c] >> 6;
    if (slowest <= (ct_mean[domain][int'(ct_class)] >> 6)) return 0;
    return int'(slowest - (ct_mean[domain][int'(ct_class)] >> 6));
  endfunction

  // Firmware writes a seed, which restarts that mean
  task automatic write_seed(int domain, ct_class_e ct_class, int value);
    @(posedge clk);
    #1;
    case (ct_class)
      CtUnique: dom_cfg[domain].ct_seed_unique = SpanW'(value);
      CtDuplicate: dom_cfg[domain].ct_seed_dup = SpanW'(value);
      default: dom_cfg[domain].ct_seed_waited = SpanW'(value);
    endcase
    ct_seed_valid = 1'b1;
    ct_seed_domain = dom_t'(domain);
    ct_seed_class = ct_class;
    ct_mean[domain][int'(ct_class)] = longint'(value) << 6;
    @(posedge clk);
    #1;
    ct_seed_valid = 1'b0;
  endtask

  task automatic setup_seeds();
    for (int d = 0; d < Cfg.NumDomains; d++) begin
      for (int c = 1; c < 4; c++) write_seed(d, ct_class_e'(c), seed_of(d, ct_class_e'(c)));
    end
  endtask

  // A command's CQE may not come before the last predicted release of its chunks
  function automatic void update_earliest(int slot);
    commands[slot].earliest_cqe = 0;
    foreach (slot_releases[slot][i])
    if (slot_releases[slot][i] > commands[slot].earliest_cqe)
      commands[slot].earliest_cqe = slot_releases[slot][i];
    foreach (held_store[i])
    if (held_store[i].slot == slot && held_store[i].arrival + held_store[i].hold >
        commands[slot].earliest_cqe)
      commands[slot].earliest_cqe = held_store[i].arrival + held_store[i].hold;
  endfunction

  // A result to hold for a domain at its share, or with the store full,
  // releases the domain's oldest held result, or passes if there is none.
  function automatic void model_store(int slot, int domain, int hold);
    int count = 0;
    int stored = 0;
    int oldest = -1;
    foreach (held_store[i]) begin
      if (!held_store[i].early) begin
        stored++;
        if (held_store[i].domain == domain) begin
          count++;
          if (oldest < 0) oldest = i;
        end
      end
    end
    if (count < int'(dom_cfg[domain].ct_share) && stored < int'(Cfg.NumTags)) begin
      held_store.push_back('{slot, domain, int'(cycle), hold, 0});
    end else if (oldest >= 0) begin
      early_expected[domain]++;
      held_store[oldest].hold  = int'(cycle) - held_store[oldest].arrival;
      held_store[oldest].early = 1;
      update_earliest(held_store[oldest].slot);
      held_store.push_back('{slot, domain, int'(cycle), hold, 0});
    end else begin
      early_expected[domain]++;
      held_store.push_back('{slot, domain, int'(cycle), 0, 1});
    end
    update_earliest(slot);
  endfunction

  // Every accepted result goes through the model, which predicts its hold
  always @(negedge clk) begin
    if (rst_n && task_done_valid && task_done_ready) begin
      automatic int slot = int'(task_done.slot);
      automatic int d = int'(task_done.domain);
      automatic int c = int'(task_done.ct_class);
      commands[slot].last_done = int'(cycle);
      if (task_done.const_time && task_done.ct_class != CtNone && task_done.status == StsSuccess) begin
        automatic int hold_before = model_hold(d, task_done.ct_class);
        ct_mean[d][c] = ct_mean[d][c] - (ct_mean[d][c] >> 6) + longint'(task_done.span);
        if (hold_before > 0) begin
          held_expected++;
          model_store(slot, d, model_hold(d, task_done.ct_class));
        end
      end
    end
  end

  // Each release matches one predicted hold, give or take the release pipeline
  always @(negedge clk) begin
    if (rst_n && stats.chunk_held) begin
      automatic int found = -1;
      held_seen++;
      // The largest predicted hold that fits, so a late release takes no
      // prediction that a shorter release still needs. The wait of an early
      // release starts when its result got past the input, which may be a
      // few cycles after the model saw it taken.
      foreach (held_store[i]) begin
        if (int'(held_cycles) >= held_store[i].hold - (held_store[i].early ? hold_slack : 0) &&
            int'(held_cycles) <= held_store[i].hold + hold_slack &&
            (found < 0 || held_store[i].hold > held_store[found].hold))
          found = i;
      end
      if (found < 0) begin
        $error("chunk released after %0d cycles, no predicted hold matches", held_cycles);
        errors++;
      end else begin
        slot_releases[held_store[found].slot].push_back(
            held_store[found].arrival + held_store[found].hold);
        held_store.delete(found);
      end
    end else if (rst_n && held_cycles != 0) begin
      $error("held_cycles %0d without a released chunk", held_cycles);
      errors++;
    end
    if (rst_n && ct_early_valid) begin
      early_seen[int'(ct_early_domain)]++;
      early_total++;
    end
  end

  // A directed command of the given results on CQ 1
  int last_slot;

  task automatic ct_command(result_t results[$]);
    int slot;
    cmd_open_t open;

    wait (free_slots.size() > 0);
    slot = free_slots.pop_front();
    outstanding_per_cq[1]++;
    commands[slot] = '{default: 0};
    commands[slot].active = 1;
    commands[slot].sqid = 1;
    commands[slot].cqid = 1;
    commands[slot].cid = next_cid[1];
    next_cid[1] = (next_cid[1] + 1) % 65536;
    slot_by_key[key_of(1, commands[slot].cid)] = slot;
    commands[slot].status = StsSuccess;
    foreach (results[i]) begin
      results[i].slot = slot;
      results[i].kind = 1;
      if (results[i].status != StsSuccess && commands[slot].status == StsSuccess)
        commands[slot].status = results[i].status;
      done_pool.push_back(results[i]);
    end
    split_pool.push_back('{slot, 0, results.size(), StsSuccess, 0, 0, CtNone, 0});
    open = '0;
    open.slot = slot_t'(slot);
    open.sqid = qid_t'(1);
    open.cqid = qid_t'(1);
    open.cid = 16'(commands[slot].cid);
    open.status = StsSuccess;
    open_queue.push_back(open);
    last_slot = slot;
    expected_cqes++;
    issued_commands++;
  endtask

  function automatic result_t chunk(bit const_time, int domain, ct_class_e ct_class, int span,
                                    status_t status = StsSuccess);
    return '{0, 1, 0, status, const_time, domain, ct_class, span};
  endfunction

  task automatic wait_idle_commands();
    wait (freed_slots == issued_commands && seen_cqes == expected_cqes);
    repeat (20) @(posedge clk);
  endtask

  // Means, the three classes, seeds and the cases that are never held, one
  // command at a time so that every hold is exact
  task automatic ct_hold_sequence();
    result_t results[$];

    // Domain 2: unique 314, duplicate 106, waited 510
    ct_command('{chunk(1, 2, CtDuplicate, 106)});
    wait_idle_commands();
    ct_command('{chunk(1, 2, CtUnique, 314)});
    wait_idle_commands();
    ct_command('{chunk(1, 2, CtDupWaited, 510)});
    wait_idle_commands();

    // Spans away from the means move them
    ct_command('{chunk(1, 2, CtDuplicate, 1000)});
    wait_idle_commands();
    ct_command('{chunk(1, 2, CtDupWaited, 3000)});
    wait_idle_commands();
    ct_command('{chunk(1, 2, CtUnique, 20)});
    wait_idle_commands();

    // Neither held nor measured: mode off, failed, no class
    ct_command('{chunk(0, 2, CtDuplicate, 90000)});
    wait_idle_commands();
    ct_command('{chunk(1, 2, CtDuplicate, 90000, StsWriteFault)});
    wait_idle_commands();
    ct_command('{chunk(1, 2, CtNone, 90000)});
    wait_idle_commands();
    ct_command('{chunk(1, 2, CtDuplicate, 106)});
    wait_idle_commands();

    // Domain 1 has unique chunks slowest
    ct_command('{chunk(1, 1, CtDuplicate, 103)});
    wait_idle_commands();
    ct_command('{chunk(1, 1, CtDupWaited, 505)});
    wait_idle_commands();
    ct_command('{chunk(1, 1, CtUnique, 801)});
    wait_idle_commands();

    // A new seed restarts its mean
    write_seed(2, CtDupWaited, 2000);
    repeat (4) @(posedge clk);
    ct_command('{chunk(1, 2, CtUnique, 314)});
    wait_idle_commands();
    write_seed(2, CtDupWaited, 0);
    write_seed(2, CtUnique, 0);
    write_seed(2, CtDuplicate, 0);
    repeat (4) @(posedge clk);
    ct_command('{chunk(1, 2, CtDuplicate, 50)});
    wait_idle_commands();

    // A command completes when its last chunk is released
    ct_command('{chunk(1, 0, CtUnique, 300), chunk(1, 0, CtNone, 0), chunk(1, 0, CtDuplicate, 100)
               });
    wait_idle_commands();
  endtask

  // Holds of different lists and unheld results overtake each other
  int cqe_cycle[int];

  task automatic ct_lists_sequence();
    int slot_a;
    int slot_b;
    int slot_c;
    int slot_d;

    // A: domain 3 duplicate, hold 406. B: domain 0 unique, hold 200.
    // C: not constant-time. D: same list as A, 30 cycles later.
    ct_command('{chunk(1, 3, CtDuplicate, 109)});
    slot_a = last_slot;
    repeat (5) @(posedge clk);
    ct_command('{chunk(1, 0, CtUnique, 300)});
    slot_b = last_slot;
    repeat (5) @(posedge clk);
    ct_command('{chunk(0, 3, CtDuplicate, 109)});
    slot_c = last_slot;
    repeat (20) @(posedge clk);
    ct_command('{chunk(1, 3, CtDuplicate, 109)});
    slot_d = last_slot;
    wait_idle_commands();
    if (!(cqe_cycle[slot_c] < cqe_cycle[slot_b] && cqe_cycle[slot_b] < cqe_cycle[slot_a] &&
          cqe_cycle[slot_a] < cqe_cycle[slot_d])) begin
      $error("CQE order A %0d B %0d C %0d D %0d", cqe_cycle[slot_a], cqe_cycle[slot_b],
             cqe_cycle[slot_c], cqe_cycle[slot_d]);
      errors++;
    end
  endtask

  // Waits until every queued result has been offered and taken
  task automatic wait_results_taken();
    wait (done_pool.size() == 0);
    @(negedge clk);
    while (task_done_valid) @(negedge clk);
  endtask

  // Domain 5 goes past its share with long holds while held results of
  // domain 6 and results that need no hold keep passing
  task automatic ct_share_sequence();
    result_t flood[$];

    write_seed(5, CtUnique, 60000);
    repeat (4) @(posedge clk);

    // Arrivals far enough apart that each early release is told apart by its
    // wait, with the classes mixed so that the oldest is taken across lists
    for (int i = 0; i < int'(dom_cfg[5].ct_share) + 6; i++) begin
      automatic ct_class_e ct_class = (i % 3 == 2) ? CtDupWaited : CtDuplicate;
      ct_command('{chunk(1, 5, ct_class, seed_of(5, ct_class))});
      repeat (40) @(posedge clk);
    end

    // A burst of domain 5 with the other results drawn in between
    for (int i = 0; i < 300; i++) begin
      automatic ct_class_e ct_class = (i % 4 == 3) ? CtDupWaited : CtDuplicate;
      flood.push_back(chunk(1, 5, ct_class, seed_of(5, ct_class)));
    end
    ct_command(flood);
    for (int i = 0; i < 8; i++) begin
      ct_command('{chunk(1, 6, CtDuplicate, seed_of(6, CtDuplicate)), chunk(0, 6, CtUnique, 500),
                 chunk(1, 5, CtUnique, 60000), chunk(1, 6, CtNone, 0)});
    end
    wait_idle_commands();
  endtask

  // Every result of domain 7 that would be held passes at once
  task automatic ct_share_zero_sequence();
    @(posedge clk);
    #1;
    dom_cfg[7].ct_share = '0;
    for (int i = 0; i < 20; i++) begin
      ct_command('{chunk(1, 7, CtDuplicate, seed_of(7, CtDuplicate)),
                 chunk(1, 8, CtDuplicate, seed_of(8, CtDuplicate)), chunk(0, 7, CtUnique, 100)});
      repeat ($urandom_range(0, 20)) @(posedge clk);
    end
    wait_idle_commands();
  endtask

  // Shares of domains 0 to 3 add up to more than the store. Once the store is
  // full, domain 2 (below its share) releases its own oldest, and domains 3
  // and 4, which hold nothing, pass their results at once.
  task automatic ct_share_over_sequence();
    @(posedge clk);
    #1;
    for (int d = 0; d < 4; d++) dom_cfg[d].ct_share = (TagW + 1)'(100);
    for (int d = 0; d < 4; d++) write_seed(d, CtUnique, 60000);
    repeat (4) @(posedge clk);

    // Each list gets a result every few cycles at most, so that the releases
    // of a list keep up with their holds once they come due
    for (int i = 0; i < 50; i++) begin
      automatic result_t fill[$];
      for (int d = 0; d < 3; d++) begin
        if (d < 2 || i < (int'(Cfg.NumTags) - 200) / 2) begin
          fill.push_back(chunk(1, d, CtDuplicate, seed_of(d, CtDuplicate)));
          fill.push_back(chunk(1, d, CtDupWaited, seed_of(d, CtDupWaited)));
        end
      end
      ct_command(fill);
      wait_results_taken();
      repeat (2) @(posedge clk);
    end
    wait_results_taken();
    repeat (20) @(posedge clk);

    for (int i = 0; i < 10; i++) begin
      ct_command('{chunk(1, 3, CtDuplicate, seed_of(3, CtDuplicate)),
                 chunk(1, 2, CtDupWaited, seed_of(2, CtDupWaited)),
                 chunk(1, 4, CtDuplicate, seed_of(4, CtDuplicate)), chunk(0, 1, CtDuplicate, 100)});
    end
    wait_idle_commands();
  endtask

  // The mode flips per command with commands of both modes in flight
  task automatic ct_mode_sequence();
    for (int i = 0; i < 120; i++) begin
      automatic int domain = $urandom_range(0, 3);
      automatic ct_class_e ct_class = ct_class_e'($urandom_range(1, 3));
      automatic bit on = $urandom_range(0, 1);
      automatic int span = on ? seed_of(domain, ct_class) : $urandom_range(0, 50000);
      ct_command('{chunk(on, domain, ct_class, span), chunk(on, domain, CtNone, 0)});
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    wait_idle_commands();
  endtask

  // Constant-time fields of a random task. With the seeds of setup_seeds, a
  // span equal to its class's seed keeps every mean where it was seeded.
  function automatic result_t random_task(int slot, status_t status);
    result_t result = '{slot, 1, 0, status, 0, 0, CtNone, 0};
    result.const_time = $urandom_range(0, 99) < ct_percent;
    result.domain = $urandom_range(0, Cfg.NumDomains - 1);
    result.ct_class = ct_class_e'($urandom_range(0, 3));
    if (ct_percent > 0) result.span = seed_of(result.domain, result.ct_class);
    return result;
  endfunction

  // One command: open, then its split and task results (or its admin answer)
  // join pools that are drained out of order.
  task automatic issue_command();
    int slot;
    int pick;
    int sq_index;
    int q;
    int tasks;
    int error_at;
    cmd_open_t open;
    status_t open_status;

    do begin
      sq_index = $urandom_range(0, NumSqUsed - 1);
      q = sq_to_cq[sq_index];
      if (outstanding_per_cq[q] >= cq_size[q] + 4 || free_slots.size() == 0) begin
        @(posedge clk);
        sq_index = -1;
      end
    end while (sq_index < 0);

    pick = $urandom_range(0, free_slots.size() - 1);
    slot = free_slots[pick];
    free_slots.delete(pick);
    outstanding_per_cq[q]++;

    commands[slot] = '{default: 0};
    commands[slot].active = 1;
    commands[slot].sqid = sq_ids[sq_index];
    commands[slot].cqid = q;
    commands[slot].cid = next_cid[sq_ids[sq_index]];
    next_cid[sq_ids[sq_index]] = (next_cid[sq_ids[sq_index]] + 1) % 65536;
    commands[slot].admin = (sq_ids[sq_index] == 0);
    slot_by_key[key_of(commands[slot].sqid, commands[slot].cid)] = slot;

    open = '0;
    open.slot = slot_t'(slot);
    open.sqid = qid_t'(commands[slot].sqid);
    open.cqid = qid_t'(q);
    open.cid = 16'(commands[slot].cid);
    open.admin = commands[slot].admin;
    open_status = StsSuccess;

    if (commands[slot].admin) begin
      commands[slot].discard = $urandom_range(0, 99) < discard_percent;
      commands[slot].dw0 = $urandom;
      commands[slot].status = ($urandom_range(0, 3) == 0) ? StsInvalidField : StsSuccess;
    end else if ($urandom_range(0, 9) == 0) begin
      open.immediate = 1'b1;
      open_status = ($urandom_range(0, 1) == 0) ? StsInvalidOpcode : StsLbaOutOfRange;
      commands[slot].status = open_status;
    end else begin
      tasks = $urandom_range(0, 6);
      error_at = ($urandom_range(0, 4) == 0) ? $urandom_range(0, tasks) : -1;
      commands[slot].status = (error_at >= 0) ? random_error() : StsSuccess;
      split_pool.push_back('{slot, 0, tasks,
                           (error_at == tasks) ? commands[slot].status : StsSuccess, 0, 0, CtNone, 0
                           });
      for (int t = 0; t < tasks; t++) begin
        done_pool.push_back(random_task(slot, (error_at == t) ? commands[slot].status : StsSuccess
                            ));
      end
    end
    open.status = open_status;
    if (commands[slot].admin) begin
      admin_pool.push_back('{slot, 2, 0, commands[slot].status, 0, 0, CtNone, 0});
    end
    if (!(commands[slot].admin && commands[slot].discard)) expected_cqes++;
    else discards++;
    open_queue.push_back(open);
    issued_commands++;
  endtask

  // ---------------------------------------------------------------------------
  // Input drivers
  // ---------------------------------------------------------------------------

  function automatic bit coin(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Result pools only hold entries whose open has been accepted
  function automatic int pick_ready(ref result_t pool[$]);
    int candidates[$];
    foreach (pool[i]) if (commands[pool[i].slot].opened) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  initial begin : drive_open
    cmd_open_valid = 1'b0;
    cmd_open = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      #1;
      if (cmd_open_valid && cmd_open_ready_seen) begin
        cmd_open_valid = 1'b0;
      end
      if (!cmd_open_valid && open_queue.size() > 0 && coin(70)) begin
        cmd_open = open_queue.pop_front();
        cmd_open_valid = 1'b1;
      end
    end
  end

  initial begin : drive_split
    int index;
    cmd_split_valid = 1'b0;
    cmd_split = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      #1;
      if (cmd_split_valid && cmd_split_ready_seen) cmd_split_valid = 1'b0;
      if (!cmd_split_valid && coin(60)) begin
        index = pick_ready(split_pool);
        if (index >= 0) begin
          cmd_split.slot = slot_t'(split_pool[index].slot);
          cmd_split.task_count = 32'(split_pool[index].count);
          cmd_split.status = split_pool[index].status;
          split_pool.delete(index);
          cmd_split_valid = 1'b1;
        end
      end
    end
  end

  initial begin : drive_done
    int index;
    task_done_valid = 1'b0;
    task_done = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      #1;
      if (task_done_valid && task_done_ready_seen) task_done_valid = 1'b0;
      if (!task_done_valid && coin(80)) begin
        index = pick_ready(done_pool);
        if (index >= 0) begin
          task_done = '0;
          task_done.slot = slot_t'(done_pool[index].slot);
          task_done.tag = tag_t'($urandom);
          task_done.status = done_pool[index].status;
          task_done.const_time = done_pool[index].const_time;
          task_done.domain = dom_t'(done_pool[index].domain);
          task_done.ct_class = done_pool[index].ct_class;
          task_done.span = SpanW'(done_pool[index].span);
          done_pool.delete(index);
          task_done_valid = 1'b1;
        end
      end
    end
  end

  initial begin : drive_admin
    int index;
    admin_cpl_valid = 1'b0;
    admin_cpl = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      #1;
      if (admin_cpl_valid && admin_cpl_ready_seen) admin_cpl_valid = 1'b0;
      if (!admin_cpl_valid && coin(30)) begin
        index = pick_ready(admin_pool);
        if (index >= 0) begin
          admin_cpl.slot = slot_t'(admin_pool[index].slot);
          admin_cpl.discard = commands[admin_pool[index].slot].discard;
          admin_cpl.dw0 = commands[admin_pool[index].slot].dw0;
          admin_cpl.status = admin_pool[index].status;
          admin_pool.delete(index);
          admin_cpl_valid = 1'b1;
        end
      end
    end
  end

  // Handshakes seen at the falling edge, used by the drivers after the next rising edge
  always @(negedge clk) begin
    cmd_open_ready_seen  <= cmd_open_valid && cmd_open_ready;
    cmd_split_ready_seen <= cmd_split_valid && cmd_split_ready;
    task_done_ready_seen <= task_done_valid && task_done_ready;
    admin_cpl_ready_seen <= admin_cpl_valid && admin_cpl_ready;
    if (rst_n && cmd_open_valid && cmd_open_ready) commands[cmd_open.slot].opened <= 1'b1;
    if (rst_n && admin_cpl_valid && admin_cpl_ready) admin_done_at[int'(admin_cpl.slot)] = cycle;
  end

  // ---------------------------------------------------------------------------
  // Host memory and write channel
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int slot;
    int q;
    int ready_at;
    bit error;
  } b_entry_t;

  logic [127:0] cq_entry[NumQueues][int];
  bit cq_unconsumed[NumQueues][int];
  longint unsigned aw_queue[$];
  longint unsigned cqe_addresses[$];
  haxi_w_t w_queue[$];
  b_entry_t b_queue[$];
  int b_errors_sent = 0;
  int io_b_sent = 0;
  int io_error_statuses = 0;

  always @(posedge clk) begin
    #1;
    host_aw_ready = coin(ready_percent);
    host_w_ready  = coin(ready_percent);
  end

  function automatic int cq_of_address(longint unsigned addr);
    foreach (cq_ids[i]) begin
      int q = cq_ids[i];
      if (addr >= cq_base[q] && addr < cq_base[q] + 64'(16 * (cq_size[q] + 1))) return q;
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (host_aw_valid && host_aw_ready) begin
        if (host_aw.len != 0) begin
          $error("CQE write with len %0d", host_aw.len);
          errors++;
        end
        aw_queue.push_back(host_aw.addr);
      end
      if (host_w_valid && host_w_ready) w_queue.push_back(host_w);
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        accept_write(aw_queue.pop_front(), w_queue.pop_front());
      end
    end
  end

  // The slot may be reused once its write response is back, so the CQE is
  // checked against its command when it is written.
  task automatic check_cqe(int slot, int q, cqe_t cqe);
    if (commands[slot].cqid != q) begin
      $error("CQE of sqid %0d cid %0d posted on CQ %0d", cqe.sqid, cqe.cid, q);
      errors++;
    end
    if (commands[slot].cqe_seen) begin
      $error("second CQE for slot %0d", slot);
      errors++;
    end
    commands[slot].cqe_seen = 1;
    cqe_cycle[slot] = int'(cycle);
    slot_releases.delete(slot);
    if (int'(cycle) < commands[slot].earliest_cqe) begin
      $error("CQE of slot %0d at %0d, its holds end at %0d", slot, cycle,
             commands[slot].earliest_cqe);
      errors++;
    end
    if (ct_directed && int'(cycle) > commands[slot].earliest_cqe + hold_slack + 40 &&
        int'(cycle) > commands[slot].last_done + 40) begin
      $error("CQE of slot %0d at %0d, late for holds ending at %0d", slot, cycle,
             commands[slot].earliest_cqe);
      errors++;
    end
    if ({cqe.sct, cqe.sc} != commands[slot].status) begin
      $error("CQE sqid %0d cid %0d status %h, expected %h", cqe.sqid, cqe.cid, {cqe.sct, cqe.sc},
             commands[slot].status);
      errors++;
    end
    if (cqe.dw0 != (commands[slot].admin ? commands[slot].dw0 : 32'h0)) begin
      $error("CQE sqid %0d cid %0d dw0 %h", cqe.sqid, cqe.cid, cqe.dw0);
      errors++;
    end
    if (cqe.sqhd != sq_head[cqe.sqid]) begin
      $error("CQE sqid %0d sqhd %0d, expected %0d", cqe.sqid, cqe.sqhd, sq_head[cqe.sqid]);
      errors++;
    end
    if (cqe.dw1 != 0 || cqe.dnr || cqe.more || cqe.crd != 0) begin
      $error("CQE reserved fields set");
      errors++;
    end
  endtask

  task automatic accept_write(longint unsigned addr, haxi_w_t beat);
    int lane = int'(addr[5:4]);
    int q = cq_of_address(addr);
    int position;
    cqe_t cqe;
    int slot;
    longint key;

    if (addr[3:0] != 0 || q < 0) begin
      $error("CQE write to %h outside every CQ", addr);
      errors++;
      return;
    end
    if (beat.strb != (64'hFFFF << (16 * lane)) || !beat.last) begin
      $error("CQE write strobes %h for lane %0d", beat.strb, lane);
      errors++;
    end
    cqe_addresses.push_back(addr);
    cqe = cqe_t'(beat.data >> (128 * lane));
    position = int'((addr - cq_base[q]) >> 4);
    if (cq_unconsumed[q].exists(position) && cq_unconsumed[q][position]) begin
      $error("CQ %0d entry %0d overwritten before the host consumed it", q, position);
      errors++;
    end
    cq_entry[q][position] = 128'(cqe);
    cq_unconsumed[q][position] = 1;
    key = key_of(int'(cqe.sqid), int'(cqe.cid));
    slot = slot_by_key.exists(key) ? slot_by_key[key] : -1;
    if (slot < 0 || !commands[slot].active) begin
      $error("CQE for unknown command sqid %0d cid %0d", cqe.sqid, cqe.cid);
      errors++;
    end else begin
      check_cqe(slot, q, cqe);
    end
    b_queue.push_back('{addr, slot, q, cycle + $urandom_range(0, b_delay_max), coin(b_error_percent)
                      });
  endtask

  // Write responses in order, after a random delay
  always @(posedge clk) begin
    #1;
    if (!rst_n) begin
      host_b_valid = 1'b0;
    end else if (!host_b_valid || b_taken) begin
      if (b_taken) void'(b_queue.pop_front());
      host_b_valid = !b_hold && b_queue.size() > 0 && int'(cycle) >= b_queue[0].ready_at;
      host_b.id = '0;
      host_b.resp = (host_b_valid && b_queue[0].error) ? 2'b10 : 2'b00;
    end
  end

  typedef struct {
    int cycle;
    int q;
  } pending_cqe_t;

  // Unsignalled CQEs per vector, over every CQ with interrupts that uses it
  pending_cqe_t uncovered[1 << VectorW][$];
  bit signalled_b[int];
  int b_cycles[$];
  int take_cycles[$];

  always @(negedge clk) begin
    b_taken <= 1'b0;
    if (rst_n && host_b_valid && host_b_ready) begin
      automatic b_entry_t entry = b_queue[0];
      b_taken <= 1'b1;
      if (entry.slot >= 0) begin
        commands[entry.slot].b_done = 1;
        if (!commands[entry.slot].admin) begin
          io_b_sent++;
          if (commands[entry.slot].status != StsSuccess) io_error_statuses++;
        end
      end
      if (entry.error) b_errors_sent++;
      else if (cq_irq[entry.q] != 0) begin
        uncovered[cq_vector[entry.q]].push_back('{cycle, entry.q});
        signalled_b[int'(cycle)] = 1;
        b_cycles.push_back(int'(cycle));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host consumer and head doorbells
  // ---------------------------------------------------------------------------

  int host_head[NumQueues] = '{default: 0};
  bit host_phase[NumQueues] = '{default: 0};
  int db_head[NumQueues] = '{default: 0};
  int consumed_since_db[NumQueues] = '{default: 0};
  int consumed_per_cq[NumQueues] = '{default: 0};
  doorbell_t db_queue[$];
  cq_consumed_t consumed_expect[$];
  int bad_db_expect = 0;
  int bad_db_seen = 0;

  function automatic bit stalled(int q);
    return q == stall_cq && int'(cycle) >= stall_start && int'(cycle) < stall_start + stall_cycles;
  endfunction

  task automatic consume(int q);
    int   position = host_head[q];
    cqe_t cqe;

    if (!cq_unconsumed[q].exists(position) || !cq_unconsumed[q][position]) return;
    cqe = cqe_t'(cq_entry[q][position]);
    if (cqe.phase != host_phase[q]) begin
      $error("CQ %0d entry %0d has phase %0b, expected %0b", q, position, cqe.phase, host_phase[q]);
      errors++;
    end
    cq_unconsumed[q][position] = 0;
    seen_cqes++;
    consumed_per_cq[q]++;
    consumed_since_db[q]++;
    host_head[q] = (host_head[q] == cq_size[q]) ? 0 : host_head[q] + 1;
    if (host_head[q] == 0) host_phase[q] = !host_phase[q];
  endtask

  always @(negedge clk) begin
    if (rst_n && setup_done) begin
      foreach (cq_ids[i]) begin
        automatic int q = cq_ids[i];
        if (!stalled(q) && coin(60)) consume(q);
        if (consumed_since_db[q] > 0 && (coin(30) || consumed_since_db[q] >= 3)) begin
          doorbell_t db;
          db.qid   = qid_t'(q);
          db.value = qptr_t'(host_head[q]);
          db_queue.push_back(db);
          consumed_since_db[q] = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    #1;
    cq_db_valid = 1'b0;
    if (rst_n && db_queue.size() > 0) begin
      automatic doorbell_t db = db_queue.pop_front();
      automatic int q = int'(db.qid);
      cq_db_valid = 1'b1;
      cq_db = db;
      if (!is_used_cq(q) || int'(db.value) > cq_size[q]) begin
        bad_db_expect++;
      end else begin
        cq_consumed_t expect_pulse;
        expect_pulse.cqid = db.qid;
        expect_pulse.count = qptr_t'((int'(db.value) - db_head[q] + cq_size[q] + 1) % (cq_size[q] + 1));
        consumed_expect.push_back(expect_pulse);
        db_head[q] = int'(db.value);
      end
    end
  end

  // A discarded admin command hands its CQ 0 entry back through cq_consumed
  int discard_returned = 0;

  always @(negedge clk) begin
    if (rst_n && cq_consumed_valid) begin
      if (cq_consumed.cqid == 0 && (consumed_expect.size() == 0 ||
                                    cq_consumed != consumed_expect[0])) begin
        discard_returned += int'(cq_consumed.count);
      end else if (consumed_expect.size() == 0) begin
        $error("cq_consumed without a doorbell");
        errors++;
      end else begin
        automatic cq_consumed_t expect_pulse = consumed_expect.pop_front();
        if (cq_consumed != expect_pulse) begin
          $error("cq_consumed cq %0d count %0d, expected cq %0d count %0d", cq_consumed.cqid,
                 cq_consumed.count, expect_pulse.cqid, expect_pulse.count);
          errors++;
        end
      end
    end
    if (rst_n && events.bad_cq_doorbell) bad_db_seen++;
  end

  // ---------------------------------------------------------------------------
  // Slot frees, statistics and interrupts
  // ---------------------------------------------------------------------------

  int cqe_error_events = 0;
  int done_stats = 0;
  int error_stats = 0;
  int msix_stats = 0;
  int msix_seen = 0;

  always @(negedge clk) begin
    if (rst_n && slot_free_valid) begin
      automatic int slot = int'(slot_free.slot);
      if (!commands[slot].active) begin
        $error("slot_free for idle slot %0d", slot);
        errors++;
      end else begin
        if (int'(slot_free.sqid) != commands[slot].sqid) begin
          $error("slot_free slot %0d sqid %0d, expected %0d", slot, slot_free.sqid,
                 commands[slot].sqid);
          errors++;
        end
        if (commands[slot].discard) begin
          if (!admin_done_at.exists(slot) || admin_done_at[slot] >= int'(cycle)) begin
            $error("discard freed slot %0d before its admin answer", slot);
            errors++;
          end
          admin_done_at.delete(slot);
        end else if (!commands[slot].b_done) begin
          $error("slot %0d freed before its CQE write response", slot);
          errors++;
        end
        commands[slot].active = 0;
        outstanding_per_cq[commands[slot].cqid]--;
        free_slots.push_back(slot);
        freed_slots++;
      end
    end
    if (rst_n) begin
      if (events.cqe_error) cqe_error_events++;
      if (stats.cmd_done) done_stats++;
      if (stats.cmd_error) error_stats++;
      if (stats.msix_sent) msix_stats++;
      if (events.fetch_error || events.dram_error || events.table_full || events.bad_sq_doorbell) begin
        $error("event raised that cq_post does not own");
        errors++;
      end
    end
  end

  // With ready_after_b, ready also comes exactly one cycle after each write
  // response that counts, to hit the last response a request still covers
  always @(posedge clk) begin
    #1;
    msix_ready = coin(msix_ready_percent) || (ready_after_b && signalled_b.exists(int'(cycle) - 1));
    if (signalled_b.exists(int'(cycle) - 4)) signalled_b.delete(int'(cycle) - 4);
  end

  // The smallest count and the shortest nonzero time of the CQs behind a set of CQEs
  function automatic void vector_limits(input int v, input int upto, output int count_limit,
                                        output int time_limit);
    count_limit = 256;
    time_limit  = 0;
    for (int i = 0; i < upto && i < uncovered[v].size(); i++) begin
      automatic int q = uncovered[v][i].q;
      if (cq_count[q] < count_limit) count_limit = cq_count[q];
      if (cq_time[q] != 0 && (time_limit == 0 || cq_time[q] < time_limit)) time_limit = cq_time[q];
    end
  endfunction

  // A request covers the CQEs whose write response came one or more cycles
  // before it was taken. In the top level the host mux's B register adds a
  // cycle, which makes this the two cycles of the specification.
  int edge_takes = 0;
  always @(negedge clk) begin
    if (rst_n && msix_valid && msix_ready) begin
      automatic int v = int'(msix_vector);
      automatic int covered = 0;
      automatic int oldest = 0;
      automatic int count_limit;
      automatic int time_limit;
      msix_seen++;
      take_cycles.push_back(int'(cycle));
      if (!vector_used.exists(v)) begin
        $error("MSI-X vector %0d that no CQ with interrupts uses", v);
        errors++;
      end else begin
        while (covered < uncovered[v].size() && uncovered[v][covered].cycle <= int'(cycle) - 1) begin
          if (covered == 0) oldest = uncovered[v][0].cycle;
          if (uncovered[v][covered].cycle == int'(cycle) - 1) edge_takes++;
          covered++;
        end
        vector_limits(v, covered, count_limit, time_limit);
        repeat (covered) void'(uncovered[v].pop_front());
        if (covered == 0) begin
          $error("MSI-X for vector %0d with no CQE write response before it", v);
          errors++;
        end else if (covered < count_limit + 1 && time_limit == 0) begin
          $error("MSI-X for vector %0d after %0d CQEs, coalescing asks %0d", v, covered,
                 count_limit + 1);
          errors++;
        end else if (covered < count_limit + 1 && int'(cycle) - oldest < (time_limit - 1) * 256) begin
          $error("MSI-X for vector %0d after %0d cycles, time limit %0d", v, int'(cycle) - oldest,
                 time_limit * 256);
          errors++;
        end
      end
    end
  end

  // Interrupts are late neither by count nor by time. Only CQEs that the
  // DUT has had time to count set the limits, so a CQE that lowers them is
  // not blamed on the CQEs ahead of it.
  int irq_slack = 0;
  always @(negedge clk) begin
    if (rst_n && setup_done) begin
      foreach (vector_used[v]) begin
        automatic int counted = 0;
        while (counted < uncovered[v].size() && uncovered[v][counted].cycle <= int'(cycle) - 8)
        counted++;
        if (counted > 0) begin
          automatic int waited = int'(cycle) - uncovered[v][0].cycle;
          automatic int count_limit;
          automatic int time_limit;
          vector_limits(v, counted, count_limit, time_limit);
          if (time_limit != 0 && waited > time_limit * 256 + irq_slack) begin
            $error("vector %0d CQE unsignalled for %0d cycles", v, waited);
            errors++;
            void'(uncovered[v].pop_front());
          end
          if (counted > count_limit + 1 + irq_slack / 4) begin
            $error("vector %0d has %0d unsignalled CQEs", v, counted);
            errors++;
            uncovered[v].delete();
          end
        end
      end
    end
  end

  // Pairs of CQEs on CQ 1 whose write responses come three cycles apart,
  // with count 0, time 0 and MSI-X ready held high. The first CQE's request
  // is taken one cycle after the second response, which covers it, so each
  // pair must make exactly one request.
  task automatic late_b_sequence();
    for (int round = 0; round < 20; round++) begin
      b_hold = 1;
      b_cycles.delete();
      take_cycles.delete();
      ct_command('{chunk(0, 0, CtNone, 0)});
      ct_command('{chunk(0, 0, CtNone, 0)});
      wait (b_queue.size() == 2);
      @(posedge clk);
      #2;
      b_queue[0].ready_at = int'(cycle) + 1;
      b_queue[1].ready_at = int'(cycle) + 4;
      b_hold = 0;
      wait_idle_commands();

      if (b_cycles.size() != 2 || b_cycles[1] - b_cycles[0] != 3) begin
        $error("round %0d: write responses at %p, not three cycles apart", round, b_cycles);
        errors++;
      end else if (take_cycles.size() != 1) begin
        $error("round %0d: %0d MSI-X requests taken at %p for write responses at %p", round,
               take_cycles.size(), take_cycles, b_cycles);
        errors++;
      end else if (take_cycles[0] != b_cycles[1] + 1) begin
        $error("round %0d: MSI-X taken at %0d, write responses at %p", round, take_cycles[0],
               b_cycles);
        errors++;
      end
      repeat ($urandom_range(0, 20)) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Queue table rewrites and statistics
  // ---------------------------------------------------------------------------

  // A directed command on the SQ sq_ids[sq_index]: an admin command answered
  // through the admin port, or an I/O command without tasks whose split
  // carries the status
  task automatic queue_command(int sq_index, status_t status);
    int slot;
    int sqid = sq_ids[sq_index];
    int q = sq_to_cq[sq_index];
    cmd_open_t open;

    wait (free_slots.size() > 0);
    slot = free_slots.pop_front();
    outstanding_per_cq[q]++;
    commands[slot] = '{default: 0};
    commands[slot].active = 1;
    commands[slot].sqid = sqid;
    commands[slot].cqid = q;
    commands[slot].cid = next_cid[sqid];
    next_cid[sqid] = (next_cid[sqid] + 1) % 65536;
    commands[slot].admin = (sqid == 0);
    commands[slot].status = status;
    slot_by_key[key_of(sqid, commands[slot].cid)] = slot;

    open = '0;
    open.slot = slot_t'(slot);
    open.sqid = qid_t'(sqid);
    open.cqid = qid_t'(q);
    open.cid = 16'(commands[slot].cid);
    open.admin = commands[slot].admin;
    open.status = StsSuccess;
    if (commands[slot].admin) begin
      commands[slot].dw0 = $urandom;
      admin_pool.push_back('{slot, 2, 0, status, 0, 0, CtNone, 0});
    end else begin
      split_pool.push_back('{slot, 0, 0, status, 0, 0, CtNone, 0});
    end
    open_queue.push_back(open);
    expected_cqes++;
    issued_commands++;
  endtask

  // Posts count commands of the SQ sq_ids[sq_index] and checks that their CQEs
  // fill the entries of its CQ in order from first_entry
  task automatic post_and_check(int sq_index, int count, int first_entry);
    int q = sq_to_cq[sq_index];
    int first = cqe_addresses.size();
    int entry;
    longint unsigned expected;

    for (int i = 0; i < count; i++) queue_command(sq_index, StsSuccess);
    wait_idle_commands();
    if (cqe_addresses.size() != first + count) begin
      $error("%0d CQE writes for %0d commands", cqe_addresses.size() - first, count);
      errors++;
    end
    for (int i = 0; i < count && first + i < cqe_addresses.size(); i++) begin
      entry = (first_entry + i) % (cq_size[q] + 1);
      expected = cq_base[q] + 64'(16 * entry);
      if (cqe_addresses[first+i] != expected) begin
        $error("CQE %0d of CQ %0d written to %h, expected %h (entry %0d)", i, q,
               cqe_addresses[first+i], expected, entry);
        errors++;
      end
    end
  endtask

  // Every CQE of the CQ consumed and its head doorbell rung
  task automatic settle_cq(int q);
    wait (consumed_since_db[q] == 0 && db_queue.size() == 0);
    repeat (4) @(posedge clk);
  endtask

  // The host starts over on a CQ that firmware has enabled again
  function automatic void restart_host_view(int q);
    host_head[q] = 0;
    host_phase[q] = 1'b1;
    db_head[q] = 0;
    consumed_since_db[q] = 0;
    cq_unconsumed[q].delete();
    cq_entry[q].delete();
  endfunction

  // SQ 3 posts on CQ 2. CQ 128 is set up last, so its words 0 to 2 were the
  // last written before any word 3 of CQ 2 alone, and the sizes of the CQs
  // differ. Each case starts with four CQEs on CQ 2.
  task automatic cq_word3_sequence();
    int entry;

    post_and_check(3, 4, 0);
    settle_cq(2);
    entry = host_head[2];
    case (test_name)
      "cq_reenable": begin
        table_write(2, 3, cq_word3(2, 1'b0));
        restart_host_view(2);
        repeat (200) @(posedge clk);
        table_write(2, 3, cq_word3(2, 1'b1));
        post_and_check(3, cq_size[2] + 4, 0);

        // New base and size while disabled, through all four words
        settle_cq(2);
        table_write(2, 3, cq_word3(2, 1'b0));
        restart_host_view(2);
        cq_base[2] = BaseRegion + 64'h2_8000;
        cq_size[2] = cq_size[2] + 3;
        write_cq_words(2);
        table_write(2, 3, cq_word3(2, 1'b1));
        post_and_check(3, cq_size[2] + 4, 0);
      end
      "cq_irq_off": begin
        cq_irq[2] = 0;
        table_write(2, 3, cq_word3(2, 1'b1));
        post_and_check(3, cq_size[2] + 4, entry);
      end
      default: begin
        // Words 0 to 2 of CQ 3 with its own values, then word 3 of CQ 2 alone
        write_cq_words(3);
        cq_irq[2] = 0;
        table_write(2, 3, cq_word3(2, 1'b1));
        post_and_check(3, cq_size[2] + 4, entry);
        post_and_check(4, 2, host_head[3]);
      end
    endcase
  endtask

  // Admin completions count in neither cmd_done nor cmd_error, whatever
  // their status or write response. I/O completions do, also one whose CQE
  // write got an error response.
  task automatic admin_stats_sequence();
    for (int i = 0; i < 22; i++) queue_command(0, (i == 9) ? status_t'({3'd1, 8'h0D}) : StsSuccess);
    wait_idle_commands();
    if (done_stats != 0 || error_stats != 0) begin
      $error("22 admin completions counted %0d done and %0d errors", done_stats, error_stats);
      errors++;
    end

    queue_command(1, StsSuccess);
    queue_command(3, StsWriteFault);
    queue_command(0, StsInvalidField);
    queue_command(4, StsSuccess);
    wait_idle_commands();
    if (done_stats != 3 || error_stats != 1) begin
      $error("3 I/O completions, 1 failed, counted %0d done and %0d errors", done_stats,
             error_stats);
      errors++;
    end

    b_error_percent = 100;
    queue_command(0, StsSuccess);
    wait_idle_commands();
    queue_command(1, StsSuccess);
    wait_idle_commands();
    b_error_percent = 0;
    if (done_stats != 4 || error_stats != 1 || b_errors_sent != 2) begin
      $error("write errors on an admin and an I/O CQE: %0d done, %0d errors, %0d write errors",
             done_stats, error_stats, b_errors_sent);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------

  // Drops everything in flight on both sides, then checks that an open is
  // taken in the first cycle after reset and completes once the CQs are set up.
  task automatic mid_traffic_reset();
    cmd_open_t first_open;

    @(posedge clk);
    #2;
    rst_n = 1'b0;
    setup_done = 0;
    {cmd_open_valid, cmd_split_valid, task_done_valid, admin_cpl_valid} = '0;
    {host_b_valid, cq_db_valid, tbl_wr_valid} = '0;
    open_queue.delete();
    split_pool.delete();
    done_pool.delete();
    admin_pool.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    db_queue.delete();
    consumed_expect.delete();
    slot_by_key.delete();
    admin_done_at.delete();
    free_slots.delete();
    foreach (commands[slot]) commands[slot] = '{default: 0};
    for (int slot = 0; slot < SlotPool; slot++)
      free_slots.push_back(slot * 10 + $urandom_range(0, 9));
    foreach (uncovered[v]) uncovered[v].delete();
    foreach (ct_mean[d, c]) ct_mean[d][c] = 0;
    held_store.delete();
    slot_releases.delete();
    {held_expected, held_seen, early_total} = '0;
    foreach (early_expected[d]) {early_expected[d], early_seen[d]} = '0;
    for (int q = 0; q < NumQueues; q++) begin
      cq_unconsumed[q].delete();
      cq_entry[q].delete();
      host_head[q] = 0;
      host_phase[q] = 1'b1;
      db_head[q] = 0;
      consumed_since_db[q] = 0;
      outstanding_per_cq[q] = 0;
    end
    {expected_cqes, seen_cqes, freed_slots, issued_commands, discards} = '0;
    discard_returned = 0;
    {b_errors_sent, io_b_sent, io_error_statuses, bad_db_expect, bad_db_seen} = '0;
    {cqe_error_events, done_stats, error_stats, msix_stats, msix_seen} = '0;
    repeat (3) @(posedge clk);

    // An open queued before release is driven in the first cycle out of reset
    issue_command();
    first_open = open_queue.pop_front();
    #1;
    rst_n = 1'b1;
    cmd_open = first_open;
    cmd_open_valid = 1'b1;
    @(negedge clk);
    if (!cmd_open_ready) begin
      $error("cmd_open not ready in the first cycle after reset");
      errors++;
    end
    if (!cq_idle) begin
      $error("cq_idle low after reset");
      errors++;
    end
    setup_queues();
    setup_done = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  // Longest run of cycles with a result offered and not taken
  int input_stall = 0;
  int input_stall_max = 0;

  always @(negedge clk) begin
    if (rst_n && task_done_valid && !task_done_ready) input_stall++;
    else input_stall = 0;
    if (input_stall > input_stall_max) input_stall_max = input_stall;
  end

  initial begin : watchdog
    #(10 * 2_000_000);
    $fatal(1, "watchdog: simulation ran past 2,000,000 cycles");
  end

  initial begin : main
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    commands_to_run = 1500;
    b_error_percent = 0;
    discard_percent = 10;
    ready_percent = 70;
    msix_ready_percent = 70;
    b_delay_max = 12;
    stall_cq = -1;
    stall_start = 0;
    stall_cycles = 0;
    directed_coalesce = 0;
    ready_after_b = 0;
    irq_slack = 400;
    case (test_name)
      "random":  ;
      "cq_full": begin
        stall_cq = 1;
        stall_start = 2000;
        stall_cycles = 8000;
      end
      "coalesce": begin
        directed_coalesce = 1;
        msix_ready_percent = 100;
        ready_percent = 100;
        b_delay_max = 4;
        irq_slack = 16;
      end
      "irq_edge": begin
        ready_after_b = 1;
        msix_ready_percent = 10;
        b_delay_max = 3;
        irq_slack = 1200;
      end
      "irq_late_b": begin
        no_coalesce = 1;
        commands_to_run = 0;
        ready_percent = 100;
        msix_ready_percent = 100;
        discard_percent = 0;
      end
      "cq_reenable", "cq_irq_off", "cq_staged_other", "admin_stats": begin
        distinct_sizes = 1;
        no_coalesce = 1;
        commands_to_run = 0;
        ready_percent = 100;
        msix_ready_percent = 100;
        discard_percent = 0;
      end
      "b_error": b_error_percent = 5;
      "backpressure": begin
        ready_percent = 25;
        msix_ready_percent = 20;
        b_delay_max = 80;
        irq_slack = 1200;
      end
      "discard": discard_percent = 60;
      "reset":   reset_after = 300 + $urandom_range(0, 200);
      "ct_random": begin
        // Releases queue behind the record's other inputs under this load, so
        // only the lower bound is tight here; the directed tests check the rest
        ct_percent = 60;
        hold_slack = 400;
      end
      "ct_hold", "ct_lists", "ct_mode": begin
        ct_directed = 1;
        hold_slack = (test_name == "ct_mode") ? 12 : 6;
        commands_to_run = 0;
        ready_percent = 100;
        b_delay_max = 2;
      end
      "ct_share", "ct_share_zero", "ct_share_over": begin
        // An early release waits at most two cycles for its pick and one
        // for a due release at the output, and the record takes a result
        // every cycle, so eight cycles leave margin but no room for a stall
        ct_directed = 1;
        hold_slack = 12;
        stall_limit = 8;
        commands_to_run = 0;
        ready_percent = 100;
        b_delay_max = 2;
      end
      default:   $fatal(1, "unknown test %s", test_name);
    endcase

    tbl_wr_valid = 1'b0;
    tbl_wr = '0;
    cq_db_valid = 1'b0;
    cq_db = '0;
    host_b_valid = 1'b0;
    host_b = '0;
    foreach (dom_cfg[d]) begin
      dom_cfg[d] = '0;
      dom_cfg[d].ct_share = (TagW + 1)'(Cfg.NumTags / Cfg.NumDomains);
    end
    ct_seed_valid  = 1'b0;
    ct_seed_domain = '0;
    ct_seed_class  = CtNone;
    foreach (sq_head[q]) sq_head[q] = qptr_t'(q * 7 + 3);
    for (int slot = 0; slot < SlotPool; slot++)
    free_slots.push_back(slot * 10 + $urandom_range(0, 9));
    foreach (host_phase[q]) host_phase[q] = 1'b1;
    foreach (commands[slot]) commands[slot] = '{default: 0};

    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    if (cq_idle !== 1'b1) begin
      $error("cq_idle low after reset");
      errors++;
    end
    setup_queues();
    setup_done = 1;
    setup_seeds();
    if (test_name == "ct_hold") ct_hold_sequence();
    if (test_name == "ct_lists") ct_lists_sequence();
    if (test_name == "ct_mode") ct_mode_sequence();
    if (test_name == "ct_share") ct_share_sequence();
    if (test_name == "ct_share_zero") ct_share_zero_sequence();
    if (test_name == "ct_share_over") ct_share_over_sequence();
    if (test_name == "irq_late_b") late_b_sequence();
    if (test_name == "cq_reenable" || test_name == "cq_irq_off" || test_name == "cq_staged_other")
      cq_word3_sequence();
    if (test_name == "admin_stats") admin_stats_sequence();

    // Doorbells the DUT must refuse
    db_queue.push_back('{qid: 8'(1), value: qptr_t'(cq_size[1] + 1)});
    db_queue.push_back('{qid: 8'(7), value: 16'd0});

    if (reset_after > 0) begin
      for (int i = 0; i < reset_after; i++) issue_command();
      repeat ($urandom_range(0, 60)) @(posedge clk);
      mid_traffic_reset();
    end

    for (int i = 0; i < commands_to_run; i++) begin
      issue_command();
      if ($urandom_range(0, 3) == 0) @(posedge clk);
    end

    // Drain
    fork
      begin
        wait (freed_slots == issued_commands && seen_cqes == expected_cqes);
      end
      begin
        repeat (200_000) @(posedge clk);
        $error("drain timed out: %0d of %0d slots freed, %0d of %0d CQEs seen", freed_slots,
               issued_commands, seen_cqes, expected_cqes);
        errors++;
      end
    join_any
    disable fork;
    repeat (4 * 256 + irq_slack + 50) @(posedge clk);

    // End checks
    if (!cq_idle) begin
      $error("cq_idle low after drain");
      errors++;
    end
    if (cqe_error_events != b_errors_sent) begin
      $error("%0d cqe_error events for %0d error responses", cqe_error_events, b_errors_sent);
      errors++;
    end
    if (done_stats != io_b_sent || error_stats != io_error_statuses || msix_stats != msix_seen)
    begin
      $error("stats done %0d/%0d error %0d/%0d msix %0d/%0d", done_stats, io_b_sent, error_stats,
             io_error_statuses, msix_stats, msix_seen);
      errors++;
    end
    if (bad_db_seen != bad_db_expect) begin
      $error("%0d bad doorbell events, expected %0d", bad_db_seen, bad_db_expect);
      errors++;
    end
    foreach (vector_used[v]) begin
      automatic int count_limit;
      automatic int time_limit;
      vector_limits(v, uncovered[v].size(), count_limit, time_limit);
      if (time_limit != 0 && uncovered[v].size() != 0) begin
        $error("vector %0d left %0d CQEs unsignalled", v, uncovered[v].size());
        errors++;
      end
      if (uncovered[v].size() > count_limit) begin
        $error("vector %0d left %0d CQEs unsignalled past its count", v, uncovered[v].size());
        errors++;
      end
    end
    if (stall_cq >= 0 && stalled_progress < 20) begin
      $error("other CQs made %0d completions while CQ %0d was full", stalled_progress, stall_cq);
      errors++;
    end
    if (stall_cq >= 0 && !stall_full_seen) begin
      $error("stalled CQ %0d never filled", stall_cq);
      errors++;
    end

    if (held_seen != held_expected || held_store.size() != 0) begin
      $error("%0d chunks released from holds, %0d predicted, %0d unmatched", held_seen,
             held_expected, held_store.size());
      errors++;
    end
    foreach (early_expected[d]) begin
      if (early_seen[d] != early_expected[d]) begin
        $error("domain %0d made %0d early releases, %0d predicted", d, early_seen[d],
               early_expected[d]);
        errors++;
      end
    end
    if (stall_limit > 0 && input_stall_max > stall_limit) begin
      $error("a result waited %0d cycles at the input, more than %0d", input_stall_max,
             stall_limit);
      errors++;
    end
    if (stall_limit > 0 && early_total == 0) begin
      $error("no early release");
      errors++;
    end
    if (ct_directed && held_expected == 0) begin
      $error("no chunk was held");
      errors++;
    end

    if (ready_after_b && edge_takes < 20) begin
      $error("only %0d requests were taken one cycle after a write response", edge_takes);
      errors++;
    end

    if (discard_returned != discards) begin
      $error("%0d CQ 0 entries returned for %0d discards", discard_returned, discards);
      errors++;
    end

    $display("%0d commands, %0d CQEs, %0d discards, %0d MSI-X, %0d B errors, %0d held",
             issued_commands, seen_cqes, discards, msix_seen, b_errors_sent, held_seen);
    $display("%0d early releases, longest input wait %0d cycles", early_total, input_stall_max);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  // Progress of other CQs while the stalled CQ is full
  always @(negedge clk) begin
    if (stall_cq >= 0 && stalled(stall_cq)) begin
      automatic int filled = 0;
      for (int p = 0; p <= cq_size[stall_cq]; p++) begin
        if (cq_unconsumed[stall_cq].exists(p)) filled += int'(cq_unconsumed[stall_cq][p]);
      end
      if (filled == cq_size[stall_cq] && !stall_full_seen) begin
        stall_full_seen = 1;
        others_at_full  = seen_cqes - consumed_per_cq[stall_cq];
      end
      if (stall_full_seen)
        stalled_progress = seen_cqes - consumed_per_cq[stall_cq] - others_at_full;
    end
  end

endmodule
