// QoS, interrupt, statistics and constant-time tests, included in the body of
// cbg_top_tests

  localparam real ConstantTimeTolerance = 0.02;

  // Statistics counters in the order of the register header
  localparam int unsigned StatCount = 15;
  localparam int unsigned StatChunkHeld = 0;
  localparam int unsigned StatMsixSent = 1;
  localparam int unsigned StatBlockFreed = 2;
  localparam int unsigned StatPinFailed = 3;
  localparam int unsigned StatCapacityExceeded = 4;
  localparam int unsigned StatMediaError = 5;
  localparam int unsigned StatMediaRetry = 6;
  localparam int unsigned StatVerifyMismatch = 7;
  localparam int unsigned StatChunkZero = 8;
  localparam int unsigned StatChunkDuplicate = 9;
  localparam int unsigned StatChunkUnique = 10;
  localparam int unsigned StatCmdError = 11;
  localparam int unsigned StatCmdDone = 12;
  localparam int unsigned StatHeldCycles = 13;
  localparam int unsigned StatCtEarly = 14;

  bit qos_stop;
  content_t held_pool[$];
  int unsigned held_next;
  cbg_host_cmd sent[int unsigned][$];

  // Written by forked threads, so kept out of the tasks' frames
  cbg_host_cmd held_guesses[$];
  cbg_host_cmd free_guesses[$];
  cbg_host_cmd toggled_unique[$];
  cbg_host_cmd toggled_dup[$];
  cbg_host_cmd steady_unique[$];
  cbg_host_cmd steady_dup[$];
  int unsigned slots_seen[int unsigned];
  longint unsigned reader_latency[$];
  longint signed lowest_level[int unsigned];

  // Returns 0 for a name that is not one of these tests
  task automatic run_qos_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_constant_time": perf_constant_time();
      "ct_waited_guess": ct_waited_guess();
      "ct_mode_change": ct_mode_change();
      "token_buckets": token_buckets();
      "wrr_urgent": wrr_urgent();
      "coalescing_msix": coalescing_msix();
      "cq_full_slow_host": cq_full_slow_host();
      "statistics": statistics();
      "cache_partition": cache_partition();
      "mshr_cap_isolation": mshr_cap_isolation();
      "identify_controller": identify_controller();
      default: found = 1'b0;
    endcase
  endtask

  // Register addresses
  function logic [15:0] ns_reg(int unsigned ns, logic [15:0] offset);
    return cbg_regs_pkg::CsrNs + 16'(cbg_regs_pkg::NsStride * ns) + offset;
  endfunction

  function logic [15:0] dom_reg(int unsigned domain, logic [15:0] offset);
    return cbg_regs_pkg::CsrDom + 16'(cbg_regs_pkg::DomStride * domain) + offset;
  endfunction

  task write_ns_ctrl(int unsigned ns);
    env.fw.write(ns_reg(ns, cbg_regs_pkg::NsCtrl), env.fw.ns_ctrl(env.cfg.ns[ns]));
  endtask

  // A queue pair made through admin commands: Create I/O CQ with its vector,
  // then Create I/O SQ with its priority
  task add_queues(int unsigned qid, int unsigned cqid, int unsigned entries, int unsigned prio,
                  int unsigned vector, bit irq, int unsigned cq_entries = 0);
    logic [31:0] dw0;
    if (cq_entries == 0) cq_entries = entries;
    if (!env.host.cqs.exists(cqid)) begin
      env.host.add_cq(cqid, cq_entries, vector, irq);
      env.admin(8'h05, {16'(cq_entries - 1), 16'(cqid)}, {16'(vector), 14'd0, irq, 1'b1},
                env.host.cqs[cqid].base, dw0);
    end
    env.host.add_sq(qid, entries, cqid);
    env.admin(8'h01, {16'(entries - 1), 16'(qid)}, {16'(cqid), 13'd0, 2'(prio), 1'b1},
              env.host.sqs[qid].base, dw0);
    env.host.enable_queues(qid);
  endtask

  // Coalescing is set by rewriting the CQ entry before the CQ carries a CQE,
  // because enabling a CQ resets its pointers
  task set_coalescing(int unsigned cqid, int unsigned count, int unsigned time_units);
    cbg_host_cq cq = env.host.cqs[cqid];
    env.fw.write_cq(cqid, cq.base, cq.entries, cq.vector, cq.irq, count, time_units, 1);
    env.host.set_coalescing(cqid, count, time_units);
  endtask

  function real mean_latency(cbg_host_cmd cmds[$]);
    real total = 0.0;
    if (cmds.size() == 0) return 0.0;
    foreach (cmds[i]) total += real'(cmds[i].complete_cycle - cmds[i].submit_cycle);
    return total / real'(cmds.size());
  endfunction

  function real relative(real value, real baseline);
    return baseline == 0.0 ? 1.0 : (value - baseline) / baseline;
  endfunction

  function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task wait_queue_below(int unsigned qid, int unsigned depth);
    while (env.host.pending(qid) >= depth) @(negedge env.host_vif.clk);
  endtask

  task wait_queue_empty(int unsigned qid);
    wait_queue_below(qid, 1);
  endtask

  // Contents held in a domain, written through one namespace and settled
  task hold_contents(int unsigned qid, int unsigned nsid, longint unsigned first_lba,
                     int unsigned count, output content_t pool[$]);
    pool.delete();
    for (int i = 0; i < count; i += 4) begin
      content_t contents[$];
      for (int c = 0; c < 4; c++) contents.push_back(unique_content());
      env.write_chunks(qid, nsid, first_lba + i, contents);
      foreach (contents[c]) pool.push_back(contents[c]);
    end
    env.quiesce_and_check();
  endtask

  function content_t next_held();
    content_t value = held_pool[held_next%held_pool.size()];
    held_next++;
    return value;
  endfunction

  // Single-chunk writes alternating between fresh and held content at
  // `depth`, to fresh LBAs. Held contents rotate through a pool much larger
  // than the depth, so no duplicate waits for another one.
  task alternate_writes(int unsigned qid, int unsigned nsid, int unsigned depth, int unsigned count,
                        longint unsigned first_lba, output cbg_host_cmd unique_cmds[$],
                        output cbg_host_cmd dup_cmds[$]);
    unique_cmds.delete();
    dup_cmds.delete();
    for (int i = 0; i < count; i++) begin
      cbg_host_cmd cmd;
      bit duplicate = i % 2 == 1;
      wait_queue_below(qid, depth);
      cmd = env.make_write(qid, nsid, first_lba + i, '{duplicate ? next_held() : unique_content()});
      env.host.submit(cmd);
      if (duplicate) dup_cmds.push_back(cmd);
      else unique_cmds.push_back(cmd);
    end
    wait_queue_empty(qid);
  endtask

  // Firmware's seeds for the constant-time means: the unique and duplicate
  // latencies of a namespace without the mode, measured at low load. Only
  // their difference matters to the hold.
  task seed_constant_time(int unsigned domain, int unsigned qid, int unsigned nsid,
                          longint unsigned first_lba);
    cbg_host_cmd unique_cmds[$];
    cbg_host_cmd dup_cmds[$];
    real gap;
    alternate_writes(qid, nsid, 8, 64, first_lba, unique_cmds, dup_cmds);
    gap = mean_latency(unique_cmds) - mean_latency(dup_cmds);
    if (gap < 0.0) gap = 0.0;
    env.cfg.dom[domain].ct_seed_dup = 256;
    env.cfg.dom[domain].ct_seed_unique = 256 + int'(gap);
    $display("test: constant-time seeds of domain %0d: unique %0d, duplicate %0d cycles", domain,
             env.cfg.dom[domain].ct_seed_unique, env.cfg.dom[domain].ct_seed_dup);
    env.fw.write(dom_reg(domain, cbg_regs_pkg::DomCtUnique), env.cfg.dom[domain].ct_seed_unique);
    env.fw.write(dom_reg(domain, cbg_regs_pkg::DomCtDup), env.cfg.dom[domain].ct_seed_dup);
  endtask

  task set_constant_time(int unsigned ns, bit enable);
    env.cfg.ns[ns].const_time = enable;
    write_ns_ctrl(ns);
  endtask

  // Full-rate models, except that the flash keeps its 50 to 400 cycle
  // latency, so that unique writes are clearly slower than duplicates
  function void set_constant_time_rates();
    set_full_rate();
    env.flash.latency_min = 50;
    env.flash.latency_max = 400;
  endfunction

  function void check_close(string what, real first, real second, real baseline);
    real gap = magnitude(first - second) / baseline;
    $display("perf: %s differ by %0.2f%% (target under %0.1f%%)", what, 100.0 * gap,
             100.0 * ConstantTimeTolerance);
    if (gap >= ConstantTimeTolerance) begin
      failures++;
      $error("test: %s differ by %0.2f%%, target under 2%%", what, 100.0 * gap);
    end
  endfunction

  // Namespace 1 in constant-time mode writes unique and duplicate chunks in
  // turn at depth 16 while namespace 3 (domain 1) floods unique writes
  task perf_constant_time();
    int unsigned warmup = 96;
    int unsigned measured = 320;
    cbg_host_cmd unique_cmds[$];
    cbg_host_cmd dup_cmds[$];
    real unique_mean;
    real dup_mean;
    void'($value$plusargs("ct_measured=%d", measured));
    set_constant_time_rates();
    use_whole_pools();
    env.bring_up(3);
    hold_contents(2, 2, 0, 64, held_pool);
    seed_constant_time(0, 2, 2, 64);
    set_constant_time(0, 1);

    flood_stop = 0;
    start_flood(3, 1, 3, 16, 1024);
    alternate_writes(1, 1, 16, warmup, 0, unique_cmds, dup_cmds);
    alternate_writes(1, 1, 16, measured, warmup, unique_cmds, dup_cmds);
    flood_stop = 1;

    unique_mean = mean_latency(unique_cmds);
    dup_mean = mean_latency(dup_cmds);
    $display(
        "perf: constant time, unique mean %0.1f cycles (%0d writes), duplicate mean %0.1f cycles (%0d writes)",
        unique_mean, unique_cmds.size(), dup_mean, dup_cmds.size());
    check_close("constant-time duplicate and unique means", dup_mean, unique_mean, unique_mean);
    env.quiesce_and_check();
  endtask

  // A tenant of domain 0 in constant-time mode writes each fresh content to
  // two LBAs at once, so one of the two waits for the other's index update,
  // and then guesses a content that namespace 2 of its domain holds or not.
  // Half of the contents not held are held by domain 1.
  task ct_waited_guess();
    int unsigned streams = 4;
    int unsigned rounds = 48;
    int unsigned skipped = 8;
    content_t other_domain[$];
    content_t guessed_held[$];
    int unsigned running;
    real held_mean;
    real free_mean;
    set_constant_time_rates();
    use_whole_pools();
    env.bring_up(4);
    hold_contents(1, 2, 0, 96, guessed_held);
    hold_contents(2, 3, 0, 48, other_domain);
    held_pool = guessed_held;
    seed_constant_time(0, 3, 2, 128);
    set_constant_time(0, 1);

    running = streams;
    for (int s = 0; s < streams; s++) begin
      automatic int unsigned stream = s;
      fork
        begin
          longint unsigned lba = 512 * stream;
          for (int round = 0; round < rounds; round++) begin
            content_t fresh = unique_content();
            content_t guess;
            bit held = round % 2 == 0;
            cbg_host_cmd cmd;
            wait_queue_below(1 + stream, 6);
            env.write_chunks(1 + stream, 1, lba, '{fresh});
            env.write_chunks(1 + stream, 1, lba + 1, '{fresh});
            if (held) guess = guessed_held[(rounds/2)*stream+round/2];
            else if (round % 4 == 1) guess = other_domain[(rounds/4)*stream+round/4];
            else guess = unique_content();
            cmd = env.make_write(1 + stream, 1, lba + 2, '{guess});
            env.host.submit(cmd);
            lba += 3;
            if (round < skipped) continue;
            if (held) held_guesses.push_back(cmd);
            else free_guesses.push_back(cmd);
          end
          running--;
        end
      join_none
    end
    wait (running == 0);
    env.wait_all_done();

    held_mean = mean_latency(held_guesses);
    free_mean = mean_latency(free_guesses);
    $display(
        "perf: guessed writes, held content mean %0.1f cycles (%0d), content not held mean %0.1f cycles (%0d)",
        held_mean, held_guesses.size(), free_mean, free_guesses.size());
    check_close("guesses of held and of new content", held_mean, free_mean, free_mean);
    env.quiesce_and_check();
  endtask

  // Constant-time mode toggled on namespace 1 with writes in flight, while
  // namespace 2 of the same domain runs without it and must not be held
  task ct_mode_change();
    int unsigned warmup = 32;
    int unsigned measured = 160;
    bit toggling = 1;
    int unsigned toggles = 0;
    int unsigned running;
    real unique_mean;
    real dup_mean;
    set_constant_time_rates();
    use_whole_pools();
    env.bring_up(2);
    hold_contents(2, 2, 0, 128, held_pool);
    seed_constant_time(0, 2, 2, 128);

    running = 2;
    fork
      while (toggling) begin
        repeat (env.rng.range(2_000, 6_000)) @(negedge env.host_vif.clk);
        if (!toggling) break;
        set_constant_time(0, !env.cfg.ns[0].const_time);
        toggles++;
      end
      begin
        alternate_writes(1, 1, 8, warmup + measured + 64, 0, toggled_unique, toggled_dup);
        running--;
      end
      begin
        alternate_writes(2, 2, 12, warmup, 256, steady_unique, steady_dup);
        alternate_writes(2, 2, 12, measured, 256 + warmup, steady_unique, steady_dup);
        running--;
      end
    join_none
    wait (running == 0);
    toggling = 0;
    env.wait_all_done();

    unique_mean = mean_latency(steady_unique);
    dup_mean = mean_latency(steady_dup);
    $display(
        "perf: namespace 2 without the mode beside %0d mode changes: unique mean %0.1f, duplicate mean %0.1f cycles",
        toggles, unique_mean, dup_mean);
    if (toggles < 4) begin
      failures++;
      $error("test: only %0d mode changes happened under traffic", toggles);
    end
    if (relative(dup_mean, unique_mean) > -ConstantTimeTolerance) begin
      failures++;
      $error("test: namespace 2 duplicates (%0.1f) are held to within 2%% of unique writes (%0.1f)",
             dup_mean, unique_mean);
    end
    set_constant_time(0, 0);
    env.quiesce_and_check();
  endtask

  // Single-chunk reads kept at `depth` on one queue until qos_stop, walking
  // `lbas` chunks
  task read_flood(int unsigned qid, int unsigned nsid, int unsigned depth, longint unsigned lbas);
    longint unsigned offset = 0;
    if (!sent.exists(qid)) sent[qid] = {};
    while (!qos_stop) begin
      cbg_host_cmd cmd;
      if (env.host.pending(qid) >= depth) begin
        @(negedge env.host_vif.clk);
        continue;
      end
      cmd = env.make_read(qid, nsid, offset, 1);
      env.host.submit(cmd);
      sent[qid].push_back(cmd);
      offset = (offset + 1) % lbas;
    end
  endtask

  function int unsigned completed_between(int unsigned qid, longint unsigned first,
                                          longint unsigned last);
    int unsigned count = 0;
    if (!sent.exists(qid)) return 0;
    foreach (sent[qid][i]) begin
      if (sent[qid][i].done && sent[qid][i].complete_cycle >= first &&
                  sent[qid][i].complete_cycle < last) begin
        count++;
      end
    end
    return count;
  endfunction

  function longint signed level(logic [31:0] value);
    return longint'(signed'(value));
  endfunction

  // Namespace 3 throttled by its byte bucket and namespace 4 by its command
  // bucket, both in domain 1 and both reading unwritten chunks, beside an
  // unthrottled reader in namespace 1 (domain 0). Reads of unwritten chunks
  // complete within about one refill period, so completions follow the
  // dispatches closely. The shared slot pool is smaller than the two caps
  // together.
  task token_buckets();
    int unsigned window = 100_000;
    int unsigned byte_rate = 2048;
    int unsigned byte_burst = 8192;
    int unsigned cmd_rate = 1;
    int unsigned cmd_burst = 2;
    int unsigned reads = 300;
    longint unsigned latency[$];
    longint unsigned alone;
    longint unsigned throttled;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    int unsigned byte_cmds;
    int unsigned read_cmds;
    int unsigned edge_cmds[int unsigned];
    logic [31:0] value;
    longint signed byte_level;
    longint signed cmd_level;
    bit monitor = 1;
    bit reader_done = 0;
    real growth;
    void'($value$plusargs("bucket_window=%d", window));
    set_full_rate();
    env.cfg.ns[2].domain  = 1;
    env.cfg.ns[3].enabled = 1;
    env.cfg.ns[3].domain  = 1;
    foreach (env.cfg.ns[ns]) begin
      env.cfg.ns[ns].slot_floor = ns < 2 ? 16 : 4;
      env.cfg.ns[ns].slot_cap   = ns < 2 ? 16 : 12;
    end
    env.cfg.shared_slots = 16;
    env.bring_up(3);

    // Reader alone
    for (longint unsigned lba = 0; lba < 64; lba += 4) begin
      env.write_chunks(1, 1, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.quiesce_and_check();
    timed_reads(reads, 64, latency);
    alone = percentile99(latency);

    // Buckets, then the throttled traffic
    env.fw.write(ns_reg(2, cbg_regs_pkg::NsByteBurst), byte_burst);
    env.fw.write(ns_reg(2, cbg_regs_pkg::NsByteRate), byte_rate);
    env.fw.write(ns_reg(3, cbg_regs_pkg::NsCmdBurst), cmd_burst);
    env.fw.write(ns_reg(3, cbg_regs_pkg::NsCmdRate), cmd_rate);
    qos_stop = 0;
    fork
      read_flood(2, 3, 48, 1024);
      read_flood(3, 4, 48, 1024);
      while (monitor) begin
        logic [31:0] count;
        for (int qid = 2; qid <= 3; qid++) begin
          env.fw.write(cbg_regs_pkg::CsrSqCountQid, qid);
          env.fw.read(cbg_regs_pkg::CsrSqCount, count);
          if (!slots_seen.exists(qid) || count[10:0] > slots_seen[qid]) slots_seen[qid] = count[10:0];
          env.fw.read(ns_reg(qid, qid == 2 ? cbg_regs_pkg::NsByteTokens : cbg_regs_pkg::NsCmdTokens),
                      count);
          if (!lowest_level.exists(qid) || level(count) < lowest_level[qid])
            lowest_level[qid] = level(count);
        end
        repeat (200) @(negedge env.host_vif.clk);
      end
    join_none
    repeat (8_000) @(negedge env.host_vif.clk);

    // The window starts at a reload, which sets both levels to their bursts.
    // The slots each SQ holds at both ends bound the commands that were
    // dispatched on one side of an end and completed on the other.
    for (int qid = 2; qid <= 3; qid++) begin
      env.fw.write(cbg_regs_pkg::CsrSqCountQid, qid);
      env.fw.read(cbg_regs_pkg::CsrSqCount, value);
      edge_cmds[qid] = value[10:0];
    end
    env.fw.write(ns_reg(2, cbg_regs_pkg::NsByteRate), byte_rate);
    env.fw.write(ns_reg(3, cbg_regs_pkg::NsCmdRate), cmd_rate);
    start_cycle = tb_cycle;
    fork
      begin
        timed_reads(reads, 64, reader_latency);
        reader_done = 1;
      end
    join_none
    repeat (window) @(negedge env.host_vif.clk);
    env.fw.read(ns_reg(2, cbg_regs_pkg::NsByteTokens), value);
    byte_level = level(value);
    env.fw.read(ns_reg(3, cbg_regs_pkg::NsCmdTokens), value);
    cmd_level = level(value);
    end_cycle = tb_cycle;
    byte_cmds = completed_between(2, start_cycle, end_cycle);
    read_cmds = completed_between(3, start_cycle, end_cycle);
    for (int qid = 2; qid <= 3; qid++) begin
      env.fw.write(cbg_regs_pkg::CsrSqCountQid, qid);
      env.fw.read(cbg_regs_pkg::CsrSqCount, value);
      edge_cmds[qid] += value[10:0];
    end
    wait (reader_done);
    throttled = percentile99(reader_latency);
    monitor   = 0;
    qos_stop  = 1;

    check_bucket("namespace 3 byte bucket", byte_cmds * 4096, byte_rate, byte_burst, byte_level,
                 end_cycle - start_cycle, 4096, edge_cmds[2]);
    check_bucket("namespace 4 command bucket", read_cmds, cmd_rate, cmd_burst, cmd_level,
                 end_cycle - start_cycle, 1, edge_cmds[3]);

    // A dispatch is let through only while the level is above zero, and the
    // eligibility lag lets at most two more follow
    for (int qid = 2; qid <= 3; qid++) begin
      longint signed floor_level = qid == 2 ? -3 * 4096 : -3;
      $display("perf: lowest level seen for namespace %0d: %0d (overshoot bound above %0d)", qid + 1,
               lowest_level[qid], floor_level);
      if (lowest_level[qid] <= floor_level) begin
        failures++;
        $error("test: namespace %0d level fell to %0d, more than two commands of overshoot", qid + 1,
               lowest_level[qid]);
      end
    end
    for (int qid = 2; qid <= 3; qid++) begin
      int unsigned limit = env.cfg.ns[qid].slot_floor + env.cfg.ns[qid].slot_cap;
      $display("perf: SQ %0d of namespace %0d held at most %0d slots (floor plus cap %0d)", qid,
               qid + 1, slots_seen[qid], limit);
      if (slots_seen[qid] > limit) begin
        failures++;
        $error("test: SQ %0d held %0d slots, floor plus cap is %0d", qid, slots_seen[qid], limit);
      end
    end
    growth = (real'(throttled) - real'(alone)) / real'(alone);
    $display("perf: reader p99 %0d cycles alone, %0d beside the throttled namespaces (%0.1f%%)",
             alone, throttled, 100.0 * growth);
    if (growth > LatencyGrowthLimit) begin
      failures++;
      $error("test: reader p99 grew %0.1f%%, target at most 25%%", 100.0 * growth);
    end
    env.quiesce_and_check();
  endtask

  // Dispatched amount over a window that starts at a reload: the burst, plus
  // the rate for every refill (the window over 256, rounded down or up),
  // minus the level at the end. The host counts completions instead of
  // dispatches, so beside the two commands of eligibility overshoot that the
  // register map allows we allow the commands that the namespace held in the
  // block at the two ends of the window.
  function void check_bucket(string what, longint unsigned seen, int unsigned rate,
                             int unsigned burst, longint signed end_level, longint unsigned cycles,
                             int unsigned unit, int unsigned held);
    longint signed low = longint'(burst) + longint'(rate) * longint'(cycles / 256) - end_level;
    longint signed high = low + rate;
    longint signed slack = longint'(2 + held) * longint'(unit);
    $display(
        "perf: %s passed %0d in %0d cycles, expected %0d to %0d (burst %0d, rate %0d per 256 cycles, level at the end %0d), allowed %0d more either way",
        what, seen, cycles, low, high, burst, rate, end_level, slack);
    if (longint'(seen) < low - slack || longint'(seen) > high + slack) begin
      failures++;
      $error("test: %s passed %0d, expected %0d to %0d within %0d", what, seen, low, high, slack);
    end
  endfunction

  // SQ of an SQE fetch in the host's log, 0 for a read outside every SQ
  function int unsigned fetch_sq(cbg_axi_burst burst);
    foreach (env.host.sqs[qid]) begin
      cbg_host_sq sq = env.host.sqs[qid];
      if (burst.addr >= sq.base && burst.addr < sq.base + 64 * sq.entries) return qid;
    end
    return 0;
  endfunction

  // Replay of the beat FIFO from the fetch beats seen at the host. Beats
  // leave in arrival order, one a cycle, and each waits for the last beat of
  // its own burst. Gives the cycle the last beat of each listed fetch left.
  function automatic void beat_fifo_passed(int unsigned indices[$],
                                          output longint unsigned passed[$]);
    longint unsigned leave = 0;
    passed.delete();
    foreach (indices[k]) passed.push_back(0);
    foreach (env.host_axi.fetch_beats[b]) begin
      cbg_axi_burst burst = env.host_axi.fetch_beats[b];
      leave = leave + 1;
      if (burst.done > leave) leave = burst.done;
      if (env.host_axi.fetch_beat_arrivals[b] > leave) leave = env.host_axi.fetch_beat_arrivals[b];
      foreach (indices[k]) if (env.host_axi.fetches[indices[k]] == burst) passed[k] = leave;
    end
  endfunction

  // Fetch bursts issued at the host by this cycle whose last beat has not come back
  function automatic int unsigned fetch_tags_taken(longint unsigned cycle);
    int unsigned taken = 0;
    foreach (env.host_axi.fetches[i]) begin
      if (env.host_axi.fetches[i].issued <= cycle && env.host_axi.fetches[i].done > cycle) taken++;
    end
    return taken;
  endfunction

  // Reads placed on every SQ without a doorbell, then the doorbells rung in
  // the order given, so that every SQ is backlogged when fetch starts
  task backlog(int unsigned qids[$], int unsigned commands);
    env.host.doorbell_batch_percent = 100;
    foreach (qids[i]) begin
      for (int c = 0; c < commands; c++) begin
        cbg_host_cmd cmd = env.make_read(qids[i], 1, 64'(env.rng.range(0, 1023)), 1);
        env.host.submit(cmd);
      end
    end
    env.host_axi.fetches.delete();
    env.host_axi.log_fetches = 1;
    foreach (qids[i]) env.host.ring_sq(qids[i]);
    env.host.doorbell_batch_percent = 0;
    env.wait_all_done();
    env.host_axi.log_fetches = 0;
  endtask

  // Weighted round robin, seen in the order of SQE fetches. A queue with a
  // burst in flight is not eligible, so the weights can only tell once more
  // queues are backlogged than there are fetch tags (16): twelve SQs each at
  // high, medium and low priority start with 32 commands each, and the class
  // shares of the SQEs fetched until the first SQ runs dry must follow the
  // weights, within the two bursts of credit overrun that the arbiter allows
  // plus one class weight for the round cut short. An urgent SQ then joins, and once its burst is back it must be
  // granted ahead of every weighted SQ.
  task wrr_urgent();
    int unsigned weights[3] = '{4, 2, 1};
    string classes[3] = '{"high", "medium", "low"};
    int unsigned per_class = 12;
    int unsigned commands = 32;
    int unsigned urgent = 3 * per_class + 1;
    int unsigned weighted[$];
    int unsigned fetched[int unsigned];
    int unsigned counts[3];
    int unsigned total = 0;
    int unsigned bursts = 0;
    int unsigned overtaken = 0;
    int unsigned urgent_fetches[$];
    longint unsigned shortest_turn = 0;
    longint unsigned longest_turn = 0;
    longint unsigned shortest_done_turn = 0;
    longint unsigned longest_done_turn = 0;
    longint unsigned passed[$];
    int unsigned tag_waits = 0;
    set_full_rate();
    env.cfg.arb_weighted = 1;
    env.cfg.arb_burst_log2 = 1;
    env.cfg.wrr_high = weights[0];
    env.cfg.wrr_medium = weights[1];
    env.cfg.wrr_low = weights[2];
    env.cfg.ns[0].slot_cap = 900;
    env.cfg.shared_slots = 900;
    env.bring_up(0);
    add_queues(1, 1, 64, 1, 1, 1, 1024);
    for (int qid = 2; qid <= urgent; qid++) begin
      add_queues(qid, 1, 64, qid == urgent ? 0 : 1 + (qid - 1) / per_class, 1, 1);
    end
    for (int qid = 1; qid < urgent; qid++) weighted.push_back(qid);

    // Weighted classes alone
    backlog(weighted, commands);
    for (int qid = 1; qid <= urgent; qid++) fetched[qid] = 0;
    foreach (env.host_axi.fetches[i]) begin
      int unsigned qid = fetch_sq(env.host_axi.fetches[i]);
      bit drained = 0;
      foreach (weighted[w]) if (fetched[weighted[w]] >= commands) drained = 1;
      if (drained) break;
      if (qid == 0) continue;
      fetched[qid] += env.host_axi.fetches[i].len + 1;
      bursts++;
    end
    foreach (counts[c]) begin
      counts[c] = 0;
      for (int q = 0; q < per_class; q++) counts[c] += fetched[1+c*per_class+q];
      total += counts[c];
    end
    $display("perf: %0d SQEs in %0d fetches before the first SQ ran dry", total, bursts);
    foreach (counts[c]) begin
      real share = total == 0 ? 0.0 : real'(counts[c]) / real'(total);
      real expected = real'(weights[c]) / 7.0;
      real allowed = real'(4 + weights[c]);
      real off = real'(counts[c]) - expected * real'(total);
      $display(
          "perf: %s class weight %0d share %0.4f expected %0.4f (%0.1f%%, %0d SQEs, %0.1f off, %0.0f allowed)",
          classes[c], weights[c], share, expected, 100.0 * relative(share, expected), counts[c], off,
          allowed);
      if (magnitude(off) > allowed) begin
        failures++;
        $error("test: %s class got %0d SQEs, %0.1f off its weight's share, %0.0f allowed",
               classes[c], counts[c], off, allowed);
      end
    end

    // Urgent SQ rung first. Its burst stays in flight until the last beat
    // has left the beat FIFO, which we replay from the beat arrivals at the
    // host. The rest of its busy time cannot be seen, so the shortest turn
    // from that point to its next burst stands for it. A weighted burst
    // issued later than that, and more than three cycles (the issue stage)
    // before the urgent SQ's next burst, overtook it. One issued while all
    // 16 fetch tags were taken is let through, because an urgent grant may
    // wait for a free tag.
    weighted.push_front(urgent);
    env.host_axi.fetch_beats.delete();
    env.host_axi.fetch_beat_arrivals.delete();
    backlog(weighted, commands);
    foreach (env.host_axi.fetches[i]) begin
      if (fetch_sq(env.host_axi.fetches[i]) == urgent) urgent_fetches.push_back(i);
    end
    beat_fifo_passed(urgent_fetches, passed);
    for (int k = 1; k < urgent_fetches.size(); k++) begin
      longint unsigned turn = env.host_axi.fetches[urgent_fetches[k]].issued - passed[k-1];
      longint unsigned done_turn = env.host_axi.fetches[urgent_fetches[k]].issued -
                env.host_axi.fetches[urgent_fetches[k-1]].done;
      if (k == 1 || turn < shortest_turn) shortest_turn = turn;
      if (turn > longest_turn) longest_turn = turn;
      if (k == 1 || done_turn < shortest_done_turn) shortest_done_turn = done_turn;
      if (done_turn > longest_done_turn) longest_done_turn = done_turn;
    end
    for (int k = 1; k < urgent_fetches.size(); k++) begin
      cbg_axi_burst next = env.host_axi.fetches[urgent_fetches[k]];
      for (int i = urgent_fetches[k-1] + 1; i < urgent_fetches[k]; i++) begin
        cbg_axi_burst burst = env.host_axi.fetches[i];
        if (fetch_sq(burst) == 0 || burst.issued <= passed[k-1] + shortest_turn ||
            burst.issued + 3 >= next.issued)
          continue;
        if (fetch_tags_taken(burst.issued) >= 16) tag_waits++;
        else overtaken++;
      end
    end
    $display(
        "perf: %0d weighted bursts overtook the urgent SQ in %0d urgent bursts; its turns from a burst's last beat to the next took %0d to %0d cycles",
        overtaken, urgent_fetches.size(), shortest_done_turn, longest_done_turn);
    $display(
        "perf: urgent turns from a burst's last beat leaving the beat FIFO took %0d to %0d cycles; %0d weighted bursts in that window were issued with every fetch tag taken",
        shortest_turn, longest_turn, tag_waits);
    if (overtaken > 0) begin
      failures++;
      $error("test: %0d weighted bursts overtook an eligible urgent SQ", overtaken);
    end
    env.quiesce_and_check();
  endtask

  // Bursts of mixed commands on one SQ, with idle gaps long enough for the
  // coalescing timers to run out
  task bursty_traffic(int unsigned qid, int unsigned bursts, longint unsigned first_lba);
    for (int b = 0; b < bursts; b++) begin
      int unsigned commands = env.rng.range(1, 9);
      for (int i = 0; i < commands; i++) begin
        longint unsigned lba = first_lba + env.rng.range(0, 63);
        wait_queue_below(qid, 16);
        if (env.rng.chance(40)) env.write_chunks(qid, 1, lba, '{unique_content()});
        else env.read_chunks(qid, 1, lba, 1);
      end
      repeat (env.rng.range(0, 1_500)) @(negedge env.host_vif.clk);
    end
  endtask

  // Two CQs on vector 1, one on vector 3, one with interrupts disabled and
  // one on vector 5 that signals every CQE, each with its own count and
  // time; the host's interrupt checker fails an early or late request
  task coalescing_msix();
    int unsigned running;
    longint unsigned cqes[int unsigned];
    set_full_rate();
    env.host_axi.msix_ready_percent = 100;
    env.host.strict_early = 1;
    env.bring_up(0);
    add_queues(1, 1, 64, 0, 1, 1);
    add_queues(2, 2, 64, 0, 1, 1);
    add_queues(3, 3, 64, 0, 3, 1);
    add_queues(4, 4, 64, 0, 4, 0);
    add_queues(5, 5, 64, 0, 5, 1);
    set_coalescing(1, 3, 2);
    set_coalescing(2, 3, 2);
    set_coalescing(3, 7, 3);
    set_coalescing(4, 1, 1);

    for (int round = 0; round < 2; round++) begin
      // The second round holds MSI-X ready low most of the time
      if (round == 1) env.host_axi.msix_ready_percent = 20;
      running = 5;
      for (int q = 1; q <= 5; q++) begin
        automatic int unsigned qid = q;
        fork
          begin
            bursty_traffic(qid, 12, 64 * (qid - 1));
            running--;
          end
        join_none
      end
      wait (running == 0);
      env.quiesce_and_check();
    end

    foreach (env.host.cqs[qid]) cqes[qid] = env.host.cqs[qid].written;
    $display(
        "perf: CQEs on CQ 1 to 4: %0d %0d %0d %0d; requests on vector 1: %0d, vector 3: %0d; %0d early, %0d late",
        cqes[1], cqes[2], cqes[3], cqes[4], env.host.interrupts.exists(1
        ) ? env.host.interrupts[1] : 0, env.host.interrupts.exists(3) ? env.host.interrupts[3] : 0,
        env.host.early_interrupts, env.host.late_interrupts);
    if (env.host.interrupts.exists(4)) begin
      failures++;
      $error("test: %0d requests on the vector of a CQ with interrupts disabled",
             env.host.interrupts[4]);
    end
  endtask

  // Small CQs shared by two SQs and a host that consumes CQEs only every 600
  // cycles: the block must hold completions back rather than overrun a CQ
  task cq_full_slow_host();
    int unsigned per_queue = 120;
    int unsigned submitted = 0;
    longint unsigned written = 0;
    int unsigned running = 3;
    env.bring_up(0);
    add_queues(1, 1, 64, 0, 1, 1, 8);
    add_queues(2, 1, 64, 0, 1, 1);
    add_queues(3, 3, 64, 0, 3, 1, 4);
    env.host.cq_poll_gap = 600;
    env.host.cq_doorbell_delay = 40;
    for (int q = 1; q <= 3; q++) begin
      automatic int unsigned qid = q;
      fork
        begin
          for (int i = 0; i < per_queue; i++) begin
            longint unsigned lba = 128 * (qid - 1) + env.rng.range(0, 127);
            wait_queue_below(qid, 32);
            if (env.rng.chance(50)) env.write_chunks(qid, 1, lba, '{unique_content()});
            else env.read_chunks(qid, 1, lba, 1);
          end
          running--;
        end
      join_none
    end
    wait (running == 0);
    env.wait_all_done();
    env.host.cq_poll_gap = 0;
    env.host.cq_doorbell_delay = 0;
    foreach (env.host.cqs[qid]) if (qid != 0) written += env.host.cqs[qid].written;
    expect_equal("CQEs written to the I/O CQs", written, 3 * per_queue);
    $display("perf: %0d CQEs through CQs of 8 and 4 entries, %0d CQ wraps", written,
             env.host.cq_wraps);
    env.quiesce_and_check();
  endtask

  // Low word first, which latches the high half
  task read_stats(output longint unsigned values[StatCount]);
    for (int i = 0; i < StatCount; i++) begin
      logic [31:0] low;
      logic [31:0] high;
      env.fw.read(cbg_regs_pkg::CsrStat + 16'(cbg_regs_pkg::StatStride * i), low);
      env.fw.read(cbg_regs_pkg::CsrStat + 16'(cbg_regs_pkg::StatStride * i) + 4, high);
      values[i] = {high[15:0], low};
    end
  endtask

  // Compares the counters' growth over a phase with the expected growth; a
  // counter whose meaning does not fix its growth in that phase is skipped
  function void check_stats(string phase, longint unsigned start_stats[StatCount],
                            longint unsigned end_stats[StatCount], longint signed expected[StatCount],
                            longint signed alternative[StatCount]);
    string names[StatCount] = '{
        "chunk_held",
        "msix_sent",
        "block_freed",
        "pin_failed",
        "capacity_exceeded",
        "media_error",
        "media_retry",
        "verify_mismatch",
        "chunk_zero",
        "chunk_duplicate",
        "chunk_unique",
        "cmd_error",
        "cmd_done",
        "held_cycles",
        "ct_early"
    };
    for (int i = 0; i < StatCount; i++) begin
      longint signed grew = longint'(end_stats[i] - start_stats[i]);
      if (expected[i] < 0) continue;
      $display("test: %s %s grew by %0d, expected %0d%s", phase, names[i], grew, expected[i],
               alternative[i] >= 0 ? $sformatf(" or %0d", alternative[i]) : "");
      if (grew != expected[i] && grew != alternative[i]) begin
        failures++;
        $error("test: %s counter %s grew by %0d, expected %0d", phase, names[i], grew, expected[i]);
      end
    end
  endfunction

  // Without constant-time mode nothing is held or released early
  function void no_stats(output longint signed values[StatCount]);
    foreach (values[i]) values[i] = -1;
    values[StatChunkHeld]  = 0;
    values[StatHeldCycles] = 0;
    values[StatCtEarly]    = 0;
  endfunction

  // Every counter against the traffic that the test sent and the faults the
  // flash model recorded, phase by phase
  task statistics();
    longint unsigned start_stats[StatCount];
    longint unsigned end_stats[StatCount];
    longint signed expected[StatCount];
    longint signed alternative[StatCount];
    content_t first[$];
    int unsigned faults_before;
    int unsigned failed_attempts;
    int unsigned final_failures;
    int unsigned corrupt_reads;
    longint unsigned free_blocks;
    longint unsigned msix_total = 0;
    env.cfg.blk_count = 256;
    env.cfg.ring_entries = 257;
    env.bring_up(1);
    read_stats(start_stats);

    // Unique and zero chunks
    for (int i = 0; i < 6; i++) begin
      content_t contents[$];
      for (int c = 0; c < 4; c++) contents.push_back(unique_content());
      env.write_chunks(1, 1, 4 * i, contents);
      foreach (contents[c]) first.push_back(contents[c]);
    end
    env.write_chunks(1, 1, 24, '{'0, '0, '0, '0});
    env.write_chunks(1, 1, 28, '{'0, '0, '0, '0});
    env.quiesce_and_check();
    read_stats(end_stats);
    no_stats(expected);
    no_stats(alternative);
    expected[StatBlockFreed] = 0;
    expected[StatPinFailed] = 0;
    expected[StatCapacityExceeded] = 0;
    expected[StatMediaError] = 0;
    expected[StatMediaRetry] = 0;
    expected[StatVerifyMismatch] = 0;
    expected[StatChunkZero] = 8;
    expected[StatChunkDuplicate] = 0;
    expected[StatChunkUnique] = 24;
    expected[StatCmdError] = 0;
    expected[StatCmdDone] = 8;
    check_stats("unique and zero writes:", start_stats, end_stats, expected, alternative);

    // Duplicates, overwrites that free blocks, reads and invalid commands
    start_stats = end_stats;
    for (int i = 0; i < 4; i++) env.write_chunks(1, 1, 64 + 4 * i, first[4*i:4*i+3]);
    env.write_chunks(1, 1, 16,
                     '{unique_content(), unique_content(), unique_content(), unique_content()});
    env.write_chunks(1, 1, 20,
                     '{unique_content(), unique_content(), unique_content(), unique_content()});
    env.quiesce_and_check();
    for (int i = 0; i < 4; i++) env.read_chunks(1, 1, 16 * i, 4);
    env.sb.invalid_allowed = 1;
    for (int i = 0; i < 2; i++) begin
      cbg_host_cmd cmd = env.make_flush(1, 1);
      cmd.opcode = 8'h7f;
      env.host.submit(cmd);
    end
    env.quiesce_and_check();
    env.sb.invalid_allowed = 0;
    read_stats(end_stats);
    expected[StatBlockFreed] = 8;
    expected[StatChunkZero] = 0;
    expected[StatChunkDuplicate] = 16;
    expected[StatChunkUnique] = 8;
    expected[StatCmdError] = 2;
    expected[StatCmdDone] = 12;
    alternative[StatCmdDone] = 10;
    check_stats("duplicates and overwrites:", start_stats, end_stats, expected, alternative);

    // Media errors on writes and reads, counted from the flash model's record
    start_stats = end_stats;
    faults_before = env.flash.faults.size();
    env.flash.media_error_percent = 20;
    env.random_traffic(24, 4, 60, 0, 0, 32, 1, 1);
    env.quiesce_and_check();
    env.flash.media_error_percent = 0;
    env.sb.check_faults_claimed();
    read_stats(end_stats);
    failed_attempts = 0;
    final_failures  = 0;
    for (int i = faults_before; i < env.flash.faults.size(); i++) begin
      if (env.flash.faults[i].corrupt) continue;
      failed_attempts++;
      if (env.flash.faults[i].final_error) final_failures++;
      $display("test: media fault on op %0d, attempt %0d", env.flash.faults[i].op,
               env.flash.faults[i].attempt);
    end
    no_stats(expected);
    no_stats(alternative);
    expected[StatPinFailed] = 0;
    expected[StatMediaError] = failed_attempts;
    alternative[StatMediaError] = final_failures;
    expected[StatMediaRetry] = failed_attempts - final_failures;
    expected[StatVerifyMismatch] = 0;
    check_stats("media errors:", start_stats, end_stats, expected, alternative);

    // Verify mode with every flash read corrupted: each duplicate mismatches
    start_stats = end_stats;
    faults_before = env.flash.faults.size();
    env.cfg.ns[0].verify = 1;
    write_ns_ctrl(0);
    env.flash.corrupt_percent = 100;
    env.image.expect_indexed  = 0;
    for (int i = 0; i < 2; i++) env.write_chunks(1, 1, 96 + 4 * i, first[4*i:4*i+3]);
    env.wait_all_done();
    env.flash.corrupt_percent = 0;
    env.quiesce_and_check();
    read_stats(end_stats);
    corrupt_reads = 0;
    for (int i = faults_before; i < env.flash.faults.size(); i++) begin
      if (env.flash.faults[i].corrupt) corrupt_reads++;
    end
    no_stats(expected);
    no_stats(alternative);
    expected[StatPinFailed] = 0;
    expected[StatMediaError] = 0;
    expected[StatVerifyMismatch] = corrupt_reads;
    expected[StatCmdDone] = 2;
    check_stats("verify mismatches:", start_stats, end_stats, expected, alternative);
    if (corrupt_reads != 8) begin
      failures++;
      $error("test: %0d corrupted verify reads, expected one per duplicate (8)", corrupt_reads);
    end

    // Capacity: six more unique chunks than the ring holds
    start_stats = end_stats;
    free_blocks = (env.cfg.ring_tail + env.cfg.ring_entries - env.cfg.ring_head) %
                env.cfg.ring_entries;
    env.sb.capacity_may_run_out = 1;
    for (longint unsigned i = 0; i < free_blocks + 6; i++) begin
      wait_queue_below(1, 8);
      env.write_chunks(1, 1, 512 + i, '{unique_content()});
    end
    env.quiesce_and_check();
    read_stats(end_stats);
    no_stats(expected);
    no_stats(alternative);
    expected[StatPinFailed] = 0;
    expected[StatCapacityExceeded] = 6;
    expected[StatMediaError] = 0;
    expected[StatCmdError] = 6;
    expected[StatCmdDone] = free_blocks + 6;
    alternative[StatCmdDone] = free_blocks;
    check_stats("capacity:", start_stats, end_stats, expected, alternative);

    // Every request the host took since reset
    foreach (env.host.interrupts[vector]) msix_total += env.host.interrupts[vector];
    $display("test: msix_sent reads %0d, the host took %0d requests", end_stats[StatMsixSent],
             msix_total);
    expect_equal("msix_sent", end_stats[StatMsixSent], msix_total);

    // Carries: cmd_done preloaded just below 2^32 carries into its high half,
    // and chunk_zero preloaded just below 2^48 wraps
    preload_stat(StatCmdDone, 48'h0000_ffff_ffff);
    preload_stat(StatChunkZero, 48'hffff_ffff_fffc);
    env.write_chunks(1, 1, 24, '{'0, '0, '0, '0});
    env.write_chunks(1, 1, 28, '{'0, '0, '0, '0});
    env.quiesce_and_check();
    read_stats(end_stats);
    expect_equal("cmd_done after the carry", end_stats[StatCmdDone], 48'h0001_0000_0001);
    expect_equal("chunk_zero after the wrap", end_stats[StatChunkZero], 48'h0000_0000_0004);
  endtask

  // High half first, then the low word
  task preload_stat(int unsigned index, logic [47:0] value);
    env.fw.write(cbg_regs_pkg::CsrStat + 16'(cbg_regs_pkg::StatStride * index) + 4,
                 {16'h0, value[47:32]});
    env.fw.write(cbg_regs_pkg::CsrStat + 16'(cbg_regs_pkg::StatStride * index), value[31:0]);
  endtask

  // DRAM line reads inside [low, high), seen at the DRAM port
  longint unsigned dram_reads[$];
  bit dram_watch;

  task watch_dram_reads();
    dram_watch = 1;
    fork
      while (dram_watch) begin
        @(negedge env.host_vif.clk);
        #1;
        if (env.dram.vif.arvalid === 1'b1 && env.dram.vif.arready === 1'b1)
          dram_reads.push_back(env.dram.vif.araddr);
      end
    join_none
  endtask

  function int unsigned reads_within(longint unsigned low, longint unsigned high);
    int unsigned count = 0;
    foreach (dram_reads[i]) if (dram_reads[i] >= low && dram_reads[i] < high) count++;
    return count;
  endfunction

  // Reads every chunk of two namespaces and counts the DRAM reads of their
  // L2P lines
  task read_pass(int unsigned chunks, output int unsigned own_misses,
                 output int unsigned shared_misses);
    dram_reads.delete();
    for (longint unsigned lba = 0; lba < chunks; lba += 4) begin
      env.read_chunks(1, 1, lba, 4);
      env.read_chunks(2, 4, lba, 4);
    end
    env.wait_all_done();
    own_misses = reads_within(env.cfg.ns[0].l2p_base, env.cfg.ns[0].l2p_base + 8 * chunks);
    shared_misses = reads_within(env.cfg.ns[3].l2p_base, env.cfg.ns[3].l2p_base + 8 * chunks);
  endtask

  // Domain 1 floods unique writes in ways 1 to 7. Namespace 1 (domain 0,
  // way 0) must keep its L2P lines; namespace 4 (domain 2, way 1) shares a
  // way with the flood and shows that the flood evicts.
  task cache_partition();
    int unsigned chunks = 64;
    longint unsigned flood_chunks = 700;
    int unsigned own_misses;
    int unsigned shared_misses;
    void'($value$plusargs("flood_chunks=%d", flood_chunks));
    set_full_rate();
    env.cfg.ns[2].domain = 1;
    env.cfg.ns[3].enabled = 1;
    env.cfg.ns[3].domain = 2;
    env.cfg.dom[0].way_mask = 8'h01;
    env.cfg.dom[1].way_mask = 8'hfe;
    env.cfg.dom[2].way_mask = 8'h02;
    env.bring_up(3);
    for (longint unsigned lba = 0; lba < chunks; lba += 4) begin
      env.write_chunks(1, 1, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
      env.write_chunks(2, 4, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.quiesce_and_check();
    watch_dram_reads();
    read_pass(chunks, own_misses, shared_misses);
    read_pass(chunks, own_misses, shared_misses);
    $display("perf: L2P line misses on a second read pass: %0d in domain 0, %0d in domain 2",
             own_misses, shared_misses);

    flood_stop = 0;
    start_flood(3, 1, 3, 32, 2048);
    wait_done_cmds('{3}, flood_chunks);
    flood_stop = 1;
    env.wait_all_done();
    read_pass(chunks, own_misses, shared_misses);
    dram_watch = 0;
    $display(
        "perf: after %0d flood writes, L2P line misses: %0d in domain 0 (own way), %0d in domain 2 (way shared with the flood)",
        flood_chunks, own_misses, shared_misses);
    if (own_misses != 0) begin
      failures++;
      $error("test: domain 0 missed %0d times on its L2P lines after the flood", own_misses);
    end
    if (shared_misses == 0) begin
      failures++;
      $error("test: the flood evicted nothing from the shared way, so the test cannot judge");
    end
    env.quiesce_and_check();
  endtask

  // Reader of namespace 1 (domain 0) whose L2P lines stay cached, alone and
  // beside namespace 3 (domain 1, MSHR cap 1) flooding unique writes, whose
  // index lookups miss
  task mshr_cap_isolation();
    int unsigned reads = 300;
    longint unsigned latency[$];
    longint unsigned alone;
    longint unsigned flooded;
    longint unsigned start_cycle;
    longint unsigned alone_cycles;
    longint unsigned flooded_cycles;
    longint unsigned flood_writes;
    real growth;
    set_full_rate();
    use_whole_pools();
    env.cfg.ns[2].domain = 1;
    env.cfg.dom[1].mshr_cap = 1;
    env.bring_up(2);
    for (longint unsigned lba = 0; lba < 64; lba += 4) begin
      env.write_chunks(1, 1, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.quiesce_and_check();
    timed_reads(64, 64, latency);

    start_cycle = tb_cycle;
    timed_reads(reads, 64, latency);
    alone_cycles = tb_cycle - start_cycle;
    alone = percentile99(latency);

    flood_stop = 0;
    start_flood(2, 1, 3, 32, 2048);
    repeat (4_000) @(negedge env.host_vif.clk);
    start_cycle  = tb_cycle;
    flood_writes = done_cmds(3);
    timed_reads(reads, 64, latency);
    flooded_cycles = tb_cycle - start_cycle;
    flooded = percentile99(latency);
    flood_writes = done_cmds(3) - flood_writes;
    flood_stop = 1;

    growth = (real'(flooded) - real'(alone)) / real'(alone);
    $display(
        "perf: hit reader alone p99 %0d cycles, %0.4f reads per cycle; beside the capped miss flood p99 %0d cycles (%0.1f%%), %0.4f reads per cycle; %0d flood writes meanwhile",
        alone, real'(reads) / real'(alone_cycles), flooded, 100.0 * growth,
        real'(reads) / real'(flooded_cycles), flood_writes);
    if (growth > LatencyGrowthLimit) begin
      failures++;
      $error("test: hit reader p99 grew %0.1f%%, target at most 25%%", 100.0 * growth);
    end
    env.quiesce_and_check();
  endtask

  // Identify Controller from the firmware model, whose SGLS follows BUILD.sgl.
  // The page is filled first, so that every byte the model leaves 0 must have
  // been written.
  task identify_controller();
    logic [31:0] dw0;
    longint unsigned page;
    logic [31:0] expected = env.cfg.sgl ? cbg_regs_pkg::IdCtrlSglsValue : 32'h0;
    int unsigned nonzero = 0;
    env.bring_up(1);
    page = env.mem.alloc_page();
    env.mem.fill_page(page, 64'hA5A5_A5A5_A5A5_A5A5);
    env.host.mark_writable(page, 4096, 1);
    env.admin(8'h06, 32'h0000_0001, 32'h0, page, dw0);
    expect_equal("SGLS", env.mem.read_dword(page + 536), expected);
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (offset != 536 && env.mem.read_dword(page + offset) != 0) nonzero++;
    end
    expect_equal("nonzero dwords besides SGLS", nonzero, 0);
    expect_equal("Identify pages sent", env.fw.identify_sent, 1);
    env.host.mark_writable(page, 4096, 0);
    env.mem.free_page(page);
    env.write_chunks(1, 1, 0, '{unique_content()});
    env.quiesce_and_check();
  endtask

