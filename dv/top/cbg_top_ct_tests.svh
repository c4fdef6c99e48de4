// Constant-time tests in verify mode, with multi-chunk writes and with store
// shares, included in the body of cbg_top_tests

  // Written by forked threads or kept across calls, so out of the tasks' frames
  cbg_host_cmd paired_unique[$];
  cbg_host_cmd paired_dup[$];
  cbg_host_cmd isolation_cmds[$];
  longint unsigned flood_submitted;

  // Returns 0 for a name that is not one of these tests
  task automatic run_ct_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_constant_time_verify": perf_constant_time_verify();
      "perf_constant_time_multi": perf_constant_time_multi();
      "ct_isolation": ct_isolation();
      "ct_share_zero": ct_share_zero();
      default: found = 1'b0;
    endcase
  endtask

  function int unsigned chunk_total(cbg_host_cmd cmds[$]);
    int unsigned total = 0;
    foreach (cmds[i]) total += cmds[i].content.size();
    return total;
  endfunction

  // Seeds from the latency gap of a namespace without the mode, at the depth
  // of the measurement, in either direction. The faster class gets 256 cycles
  // and the slower one 256 plus the gap, since only the difference sets the
  // hold.
  task seed_both_ways(int unsigned domain, int unsigned qid, int unsigned nsid, int unsigned depth,
                      int unsigned count, longint unsigned first_lba, output real gap);
    cbg_host_cmd unique_cmds[$];
    cbg_host_cmd dup_cmds[$];
    alternate_writes(qid, nsid, depth, count, first_lba, unique_cmds, dup_cmds);
    gap = mean_latency(unique_cmds) - mean_latency(dup_cmds);
    env.cfg.dom[domain].ct_seed_unique = 256 + (gap > 0.0 ? int'(gap) : 0);
    env.cfg.dom[domain].ct_seed_dup = 256 + (gap < 0.0 ? int'(-gap) : 0);
    $display(
        "test: without the mode unique mean %0.1f, duplicate mean %0.1f cycles; seeds of domain %0d: unique %0d, duplicate %0d",
        mean_latency(unique_cmds), mean_latency(dup_cmds), domain,
        env.cfg.dom[domain].ct_seed_unique, env.cfg.dom[domain].ct_seed_dup);
    env.fw.write(dom_reg(domain, cbg_regs_pkg::DomCtUnique), env.cfg.dom[domain].ct_seed_unique);
    env.fw.write(dom_reg(domain, cbg_regs_pkg::DomCtDup), env.cfg.dom[domain].ct_seed_dup);
  endtask

  // The slowest class is never held and every other classed chunk is, as
  // long as the two means stay apart. We allow 2% either way for a moment in
  // which they cross. The mean hold is the gap of the spans, which the seeding
  // phase measured from the host before the mode was on and at another
  // depth or command size, so it only has to fall within a factor of two of
  // it.
  function void check_held(string what, longint unsigned start_stats[StatCount],
                           longint unsigned end_stats[StatCount], int unsigned fast_chunks,
                           int unsigned slow_chunks, real gap);
    longint unsigned held = end_stats[StatChunkHeld] - start_stats[StatChunkHeld];
    longint unsigned cycles = end_stats[StatHeldCycles] - start_stats[StatHeldCycles];
    real mean_hold = held == 0 ? 0.0 : real'(cycles) / real'(held);
    real expected_hold = magnitude(gap);
    $display(
        "perf: %s, chunk_held grew by %0d for %0d chunks of the faster class and %0d of the slower, held_cycles by %0d (mean hold %0.1f cycles, gap without the mode %0.1f)",
        what, held, fast_chunks, slow_chunks, cycles, mean_hold, expected_hold);
    if (held + fast_chunks / 50 < fast_chunks || held > fast_chunks + slow_chunks / 50) begin
      failures++;
      $error("test: %s, %0d chunks held, expected the %0d of the faster class", what, held,
             fast_chunks);
    end
    if (mean_hold < 0.5 * expected_hold || mean_hold > 2.0 * expected_hold) begin
      failures++;
      $error("test: %s, mean hold %0.1f cycles is not within a factor of two of the gap %0.1f", what,
             mean_hold, expected_hold);
    end
  endfunction

  // Mean of the paired differences and twice its standard error, which shows
  // whether the figure has settled
  function void paired_spread(cbg_host_cmd first[$], cbg_host_cmd second[$], output real mean,
                              output real spread);
    int unsigned pairs = first.size() < second.size() ? first.size() : second.size();
    real sum = 0.0;
    real squares = 0.0;
    mean   = 0.0;
    spread = 0.0;
    if (pairs < 2) return;
    for (int i = 0; i < pairs; i++) begin
      real difference = real'(first[i].complete_cycle - first[i].submit_cycle) -
            real'(second[i].complete_cycle - second[i].submit_cycle);
      sum += difference;
      squares += difference * difference;
    end
    mean   = sum / real'(pairs);
    spread = 2.0 * $sqrt((squares / real'(pairs) - mean * mean) / real'(pairs - 1));
  endfunction

  // Namespace 1 in constant-time and verify mode writes unique and duplicate
  // chunks in turn at depth 16 while namespace 3 (domain 1) reads its chunks
  // from flash at depth 40. Those reads keep the flash read stream busy, so a
  // duplicate's verify read waits and duplicates become the slower class.
  // Namespace 2 (verify on, no constant time) measures the gap under the same
  // load for the seeds, and the unique chunks must then be the ones held.
  task perf_constant_time_verify();
    int unsigned warmup = 256;
    int unsigned measured = 320;
    int unsigned read_depth = 40;
    cbg_host_cmd unique_cmds[$];
    cbg_host_cmd dup_cmds[$];
    content_t read_pool[$];
    longint unsigned start_stats[StatCount];
    longint unsigned end_stats[StatCount];
    int unsigned unique_chunks = 0;
    int unsigned dup_chunks = 0;
    real gap;
    real unique_mean;
    real dup_mean;
    real difference;
    real spread;
    void'($value$plusargs("ct_measured=%d", measured));
    void'($value$plusargs("ct_read_depth=%d", read_depth));
    void'($value$plusargs("ct_warmup=%d", warmup));
    set_constant_time_rates();
    use_whole_pools();
    env.cfg.ns[0].verify = 1;
    env.cfg.ns[1].verify = 1;
    env.bring_up(3);
    hold_contents(2, 2, 0, 64, held_pool);
    hold_contents(3, 3, 0, 64, read_pool);

    qos_stop = 0;
    fork
      read_flood(3, 3, read_depth, 64);
    join_none
    repeat (2_000) @(negedge env.host_vif.clk);
    seed_both_ways(0, 2, 2, 16, 96, 64, gap);
    set_constant_time(0, 1);
    read_stats(start_stats);
    alternate_writes(1, 1, 16, warmup, 0, unique_cmds, dup_cmds);
    unique_chunks += unique_cmds.size();
    dup_chunks += dup_cmds.size();
    alternate_writes(1, 1, 16, measured, warmup, unique_cmds, dup_cmds);
    unique_chunks += unique_cmds.size();
    dup_chunks += dup_cmds.size();
    qos_stop = 1;

    unique_mean = mean_latency(unique_cmds);
    dup_mean = mean_latency(dup_cmds);
    paired_spread(dup_cmds, unique_cmds, difference, spread);
    $display(
        "perf: constant time with verify, unique mean %0.1f cycles (%0d writes), duplicate mean %0.1f cycles (%0d writes), paired difference %0.1f +- %0.1f",
        unique_mean, unique_cmds.size(), dup_mean, dup_cmds.size(), difference, spread);
    check_close("constant-time verify-mode duplicate and unique means", dup_mean, unique_mean,
                unique_mean);
    env.wait_all_done();
    repeat (256) @(negedge env.host_vif.clk);
    read_stats(end_stats);
    if (gap < 0.0) check_held("verify mode", start_stats, end_stats, unique_chunks, dup_chunks, gap);
    else check_held("verify mode", start_stats, end_stats, dup_chunks, unique_chunks, gap);
    read_back(1, 0, 64);
    env.quiesce_and_check();
  endtask

  // Pairs of one unique and one duplicate write of equal size, 2 to 8 chunks
  // drawn per pair, the pair's order alternating, to fresh LBAs at `depth`
  // commands
  task paired_writes(int unsigned qid, int unsigned nsid, int unsigned depth, int unsigned pairs,
                     longint unsigned first_lba, output longint unsigned next_lba);
    longint unsigned lba = first_lba;
    for (int pair = 0; pair < pairs; pair++) begin
      int unsigned chunks = env.rng.range(2, 8);
      for (int turn = 0; turn < 2; turn++) begin
        bit duplicate = (turn == 0) == (pair % 2 == 1);
        content_t contents[$];
        cbg_host_cmd cmd;
        for (int c = 0; c < chunks; c++) begin
          contents.push_back(duplicate ? next_held() : unique_content());
        end
        wait_queue_below(qid, depth);
        cmd = env.make_write(qid, nsid, lba, contents);
        env.host.submit(cmd);
        lba += chunks;
        if (duplicate) paired_dup.push_back(cmd);
        else paired_unique.push_back(cmd);
      end
    end
    wait_queue_empty(qid);
    next_lba = lba;
  endtask

  // Namespace 1 in constant-time mode writes unique and duplicate commands
  // of 2 to 8 chunks in pairs of equal size. A command completes with its
  // last chunk, so its latency is the largest of its chunks' and the hold of
  // each chunk by the mean gap does not by itself make those largest values
  // equal. We keep 3 commands in flight, at most 24 chunks, so that no chunk
  // waits a whole hash for a free SHA engine, which would swamp the figure.
  task perf_constant_time_multi();
    int unsigned warmup = 12;
    int unsigned measured = 80;
    longint unsigned lba;
    longint unsigned start_stats[StatCount];
    longint unsigned end_stats[StatCount];
    int unsigned unique_chunks;
    int unsigned dup_chunks;
    real gap;
    real unique_mean;
    real dup_mean;
    real difference;
    real spread;
    real size_unique[int unsigned];
    real size_dup[int unsigned];
    int unsigned size_pairs[int unsigned];
    void'($value$plusargs("ct_pairs=%d", measured));
    set_constant_time_rates();
    use_whole_pools();
    env.bring_up(2);
    hold_contents(2, 2, 0, 128, held_pool);
    seed_both_ways(0, 2, 2, 8, 64, 128, gap);
    set_constant_time(0, 1);
    read_stats(start_stats);

    paired_writes(1, 1, 3, warmup, 0, lba);
    unique_chunks = chunk_total(paired_unique);
    dup_chunks = chunk_total(paired_dup);
    paired_unique.delete();
    paired_dup.delete();
    paired_writes(1, 1, 3, measured, lba, lba);
    unique_chunks += chunk_total(paired_unique);
    dup_chunks += chunk_total(paired_dup);

    unique_mean = mean_latency(paired_unique);
    dup_mean = mean_latency(paired_dup);
    paired_spread(paired_dup, paired_unique, difference, spread);
    foreach (paired_unique[i]) begin
      int unsigned chunks = paired_unique[i].content.size();
      if (!size_pairs.exists(chunks)) begin
        size_pairs[chunks] = 0;
        size_unique[chunks] = 0.0;
        size_dup[chunks] = 0.0;
      end
      size_pairs[chunks]++;
      size_unique[chunks] += real'(paired_unique[i].complete_cycle - paired_unique[i].submit_cycle);
      size_dup[chunks] += real'(paired_dup[i].complete_cycle - paired_dup[i].submit_cycle);
    end
    foreach (size_pairs[chunks]) begin
      $display("perf: %0d-chunk writes, unique mean %0.1f, duplicate mean %0.1f cycles (%0d pairs)",
               chunks, size_unique[chunks] / real'(size_pairs[chunks]),
               size_dup[chunks] / real'(size_pairs[chunks]), size_pairs[chunks]);
    end
    $display(
        "perf: constant time with 2 to 8 chunks, unique mean %0.1f cycles (%0d writes), duplicate mean %0.1f cycles (%0d writes), paired difference %0.1f +- %0.1f",
        unique_mean, paired_unique.size(), dup_mean, paired_dup.size(), difference, spread);
    check_close("constant-time multi-chunk duplicate and unique means", dup_mean, unique_mean,
                unique_mean);
    env.wait_all_done();
    repeat (256) @(negedge env.host_vif.clk);
    read_stats(end_stats);
    check_held("multi-chunk writes", start_stats, end_stats, dup_chunks, unique_chunks, gap);
    read_back(1, 0, 64);
    env.quiesce_and_check();
  endtask

  // Unique writes of `chunks` chunks on queue 1 of namespace 1, held at
  // `depth` commands until flood_stop
  task isolation_flood(int unsigned depth, int unsigned chunks);
    longint unsigned lba = 0;
    while (!flood_stop) begin
      content_t contents[$];
      if (env.host.pending(1) >= depth) begin
        @(negedge env.host_vif.clk);
        continue;
      end
      for (int c = 0; c < chunks; c++) contents.push_back(unique_content());
      env.write_chunks(1, 1, lba, contents);
      flood_submitted += chunks;
      lba = (lba + chunks) % 2048;
    end
  endtask

  // Namespace 3 (domain 1) at `depth`: reads of its 64 written chunks
  // alternating with unique writes after them, one chunk each. Ends the
  // test once the traffic has taken `limit` cycles.
  task isolation_traffic(int unsigned count, int unsigned depth, int unsigned limit);
    longint unsigned start = tb_cycle;
    isolation_cmds.delete();
    for (int i = 0; i <= count; i++) begin
      cbg_host_cmd cmd;
      int unsigned room = i < count ? depth : 1;
      forever begin
        if (env.host.pending(2) < room) break;
        if (tb_cycle - start > limit) isolation_stuck(count, limit);
        @(negedge env.host_vif.clk);
      end
      if (i == count) break;
      if (i % 2 == 0) cmd = env.make_read(2, 3, 64'((i / 2) % 64), 1);
      else cmd = env.make_write(2, 3, 64'(64 + i / 2), '{unique_content()});
      env.host.submit(cmd);
      isolation_cmds.push_back(cmd);
    end
  endtask

  task isolation_stuck(int unsigned count, int unsigned limit);
    longint unsigned latency[$];
    longint unsigned oldest = 0;
    longint unsigned p99 = 0;
    foreach (isolation_cmds[i]) begin
      if (isolation_cmds[i].done) begin
        latency.push_back(isolation_cmds[i].complete_cycle - isolation_cmds[i].submit_cycle);
      end else if (tb_cycle - isolation_cmds[i].submit_cycle > oldest) begin
        oldest = tb_cycle - isolation_cmds[i].submit_cycle;
      end
    end
    if (latency.size() > 0) p99 = percentile99(latency);
    failures++;
    $error(
        "test: namespace 3 completed %0d of %0d commands in %0d cycles (mean %0.1f, p99 %0d cycles), its oldest open command has waited %0d cycles",
        latency.size(), count, limit, mean_of(latency), p99, oldest);
    $fatal(1, "test: namespace 3 is stuck");
  endtask

  task check_ct_shares(string when);
    for (int domain = 0; domain < 16; domain++) begin
      int unsigned share;
      env.fw.read_ct_share(domain, share);
      if (share != env.fw.ct_share_of(domain)) begin
        failures++;
        $error("test: %s, DOM_CT_SHARE of domain %0d reads %0d, expected %0d", when, domain, share,
               env.fw.ct_share_of(domain));
      end
    end
  endtask

  function int unsigned ct_early_events();
    return env.fw.events_seen.exists(cbg_regs_pkg::EvtCtEarly) ?
        env.fw.events_seen[cbg_regs_pkg::EvtCtEarly] : 0;
  endfunction

  // Waits until domain 0 has released early every flood chunk but the
  // share, which means the rest have all arrived, or until `limit` cycles
  task wait_flood_arrived(int unsigned base, int unsigned share, int unsigned limit);
    int unsigned count;
    int unsigned waited = 0;
    forever begin
      env.fw.read_ct_early(0, count);
      if (longint'(count) - longint'(base) + share >= flood_submitted) break;
      if (waited > limit) begin
        $display("test: %0d of %0d flood chunks released early after %0d cycles", count - base,
                 flood_submitted, waited);
        break;
      end
      repeat (256) @(negedge env.host_vif.clk);
      waited += 256;
    end
  endtask

  // One run of ct_isolation. Namespace 1 (domain 0) floods unique writes
  // with constant-time mode as `mode` says, and namespace 3 (domain 1, no
  // constant time) sends its traffic once the flood has run for `warmup`
  // cycles. Returns the latencies of namespace 3's commands.
  task isolation_run(bit mode, int unsigned flood_depth, int unsigned flood_chunks,
                     int unsigned depth, int unsigned count, int unsigned warmup,
                     int unsigned share, int unsigned limit, output longint unsigned latency[$]);
    int unsigned shares[int unsigned];
    int unsigned early_base = 'h100;
    int unsigned early_count[16];
    int unsigned events_before;
    longint unsigned start_stats[StatCount];
    longint unsigned end_stats[StatCount];
    longint unsigned early_start;
    longint unsigned early_end;
    longint unsigned bytes_start;
    longint unsigned chunks;
    longint unsigned early;
    longint unsigned held;
    longint unsigned held_cycles;
    logic [31:0] events;
    string phase = mode ? "mode on" : "mode off";

    env.cfg.ns[0].const_time = mode;
    env.bring_up(2);
    check_ct_shares({phase, ", after reset"});
    shares[0]  = share;
    shares[15] = 2 * cbg_fw_model::CtShareReset - share;
    env.fw.write_ct_shares(shares);
    check_ct_shares({phase, ", after the share writes"});

    // Data for namespace 3 to read
    for (longint unsigned lba = 0; lba < 64; lba += 4) begin
      env.write_chunks(2, 3, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.quiesce_and_check();

    env.fw.write_ct_early(0, early_base);
    read_stats(start_stats);
    env.fw.read_stat(cbg_regs_pkg::StatCtEarly, early_start);
    events_before = ct_early_events();
    bytes_start = done_bytes(1);
    flood_submitted = 0;

    flood_stop = 0;
    fork
      isolation_flood(flood_depth, flood_chunks);
    join_none
    repeat (warmup) @(negedge env.host_vif.clk);
    isolation_traffic(count, depth, limit);
    flood_stop = 1;

    // A zero duplicate seed ends the hold of what domain 0 still holds
    if (mode) wait_flood_arrived(early_base, share, 200_000);
    env.fw.write(dom_reg(0, cbg_regs_pkg::DomCtDup), 0);
    env.wait_all_done();
    repeat (256) @(negedge env.host_vif.clk);

    // Counters, early counts and the event
    read_stats(end_stats);
    env.fw.read_stat(cbg_regs_pkg::StatCtEarly, early_end);
    for (int domain = 0; domain < 16; domain++) env.fw.read_ct_early(domain, early_count[domain]);
    env.fw.read(cbg_regs_pkg::CsrEvents, events);
    chunks = (done_bytes(1) - bytes_start) / 4096;
    early = early_end - early_start;
    held = end_stats[StatChunkHeld] - start_stats[StatChunkHeld];
    held_cycles = end_stats[StatHeldCycles] - start_stats[StatHeldCycles];
    $display(
        "perf: ct_isolation %s, %0d flood chunks written of %0d sent, ct_early grew by %0d, DOM_CT_EARLY of domain 0 reads %0d from %0d, chunk_held grew by %0d, held_cycles by %0d (mean hold %0.1f cycles), %0d ct_early events",
        phase, chunks, flood_submitted, early, early_count[0], early_base, held, held_cycles,
        held == 0 ? 0.0 : real'(held_cycles) / real'(held), ct_early_events() - events_before);
    expect_equal({phase, ", flood chunks written"}, chunks, flood_submitted);
    for (int domain = 1; domain < 16; domain++) begin
      if (early_count[domain] != 0) begin
        failures++;
        $error("test: %s, DOM_CT_EARLY of domain %0d reads %0d, expected 0", phase, domain,
               early_count[domain]);
      end
    end
    if (early_count[0] != early_base + early) begin
      failures++;
      $error(
          "test: %s, DOM_CT_EARLY of domain 0 reads %0d, expected %0d plus ct_early's growth %0d",
          phase, early_count[0], early_base, early);
    end
    if (mode) begin
      // Every flood chunk is held, and all but the last `share` are pushed
      // out early by a later arrival, since the hold outlasts the run
      if (chunks <= share) begin
        failures++;
        $error("test: %s, only %0d flood chunks, fewer than the share %0d", phase, chunks, share);
      end
      expect_equal({phase, ", chunk_held growth"}, held, chunks);
      expect_equal({phase, ", ct_early growth"}, early, chunks - share);
      if (held_cycles == 0) begin
        failures++;
        $error("test: %s, held_cycles did not grow", phase);
      end
      if (ct_early_events() == events_before && !events[cbg_regs_pkg::EvtCtEarly]) begin
        failures++;
        $error("test: %s, event ct_early was never set", phase);
      end
    end else begin
      expect_equal({phase, ", chunk_held growth"}, held, 0);
      expect_equal({phase, ", held_cycles growth"}, held_cycles, 0);
      expect_equal({phase, ", ct_early growth"}, early, 0);
      if (ct_early_events() != events_before || events[cbg_regs_pkg::EvtCtEarly]) begin
        failures++;
        $error("test: %s, event ct_early was set", phase);
      end
    end

    latency.delete();
    foreach (isolation_cmds[i]) begin
      latency.push_back(isolation_cmds[i].complete_cycle - isolation_cmds[i].submit_cycle);
    end
    read_back(1, 0, 64);
    env.quiesce_and_check();
  endtask

  function real mean_of(longint unsigned values[$]);
    real total = 0.0;
    if (values.size() == 0) return 0.0;
    foreach (values[i]) total += real'(values[i]);
    return total / real'(values.size());
  endfunction

  // Reset, then give every model a fresh generator from `seed`, and restart
  // host pages, command ids and content values. Pages of the second run sit
  // 64 GiB above those of the first, so no stale queue entry is read back,
  // and only the high address bits differ between the runs.
  task isolation_restart(longint unsigned seed, longint unsigned page_base,
                         int unsigned first_value);
    env.fw.set_fetch(0, 1);
    env.pulse_reset(4);
    env.fw.ct_share.delete();
    #1;
    env.rng = new(seed);
    env.mem.rng = env.rng.fork_child();
    env.host_axi.rng = env.rng.fork_child();
    env.host.rng = env.rng.fork_child();
    env.dram.rng = env.rng.fork_child();
    env.flash.rng = env.rng.fork_child();
    env.fw.rng = env.rng.fork_child();
    env.mem.next_page = page_base;
    env.host.next_cid.delete();
    env.next_value = first_value;
  endtask

  // Domain 0 in constant-time mode floods unique writes of 8 chunks at
  // depth 64, with a duplicate seed that would hold each chunk far longer
  // than the flood takes to fill NumTags entries, while namespace 3 of
  // domain 1 reads and writes at depth 8. The same traffic runs again after
  // a reset with the mode off, and namespace 3 may be at most 5% slower in
  // the first run. Both runs start from the same reset and the same model
  // draws, so they differ only in the mode.
  task ct_isolation();
    int unsigned flood_depth = 64;
    int unsigned flood_chunks = 8;
    int unsigned depth = 8;
    int unsigned count = 800;
    int unsigned warmup = 16_000;
    int unsigned share = 24;
    int unsigned dup_seed = 120_000;
    int unsigned limit = 1_800_000;
    bit first_mode = 1;
    string first_phase;
    longint unsigned latency_on[$];
    longint unsigned latency_off[$];
    real mean_on;
    real mean_off;
    longint unsigned p99_on;
    longint unsigned p99_off;
    longint unsigned stimulus = env.rng.next();
    int unsigned first_value = env.next_value;
    void'($value$plusargs("ct_flood_depth=%d", flood_depth));
    void'($value$plusargs("ct_flood_chunks=%d", flood_chunks));
    void'($value$plusargs("ct_depth=%d", depth));
    void'($value$plusargs("ct_commands=%d", count));
    void'($value$plusargs("ct_warmup=%d", warmup));
    void'($value$plusargs("ct_share=%d", share));
    void'($value$plusargs("ct_dup_seed=%d", dup_seed));
    void'($value$plusargs("ct_limit=%d", limit));
    void'($value$plusargs("ct_first_mode=%d", first_mode));
    set_full_rate();
    use_whole_pools();
    env.io_entries = 256;
    env.cfg.dom[0].ct_seed_unique = 256;
    env.cfg.dom[0].ct_seed_dup = dup_seed;

    isolation_restart(stimulus, 64'h0000_0200_0000_0000, first_value);
    isolation_run(first_mode, flood_depth, flood_chunks, depth, count, warmup, share, limit,
                  latency_on);
    isolation_restart(stimulus, 64'h0000_0210_0000_0000, first_value);
    isolation_run(0, flood_depth, flood_chunks, depth, count, warmup, share, limit, latency_off);

    mean_on  = mean_of(latency_on);
    mean_off = mean_of(latency_off);
    p99_on   = percentile99(latency_on);
    p99_off  = percentile99(latency_off);
    latency_on.sort();
    latency_off.sort();
    first_phase = first_mode ? "on" : "off";
    $display(
        "perf: ct_isolation, namespace 3 mean %0.1f, p99 %0d and largest %0d cycles in the first run (mode %s), mean %0.1f, p99 %0d and largest %0d cycles in the second (mode off), %0d commands each",
        mean_on, p99_on, latency_on[$], first_phase, mean_off, p99_off, latency_off[$],
        latency_on.size());
    if (mean_on > 1.05 * mean_off) begin
      failures++;
      $error("test: namespace 3 mean %0.1f cycles in the first run, more than 5%% above %0.1f",
             mean_on, mean_off);
    end
    if (real'(p99_on) > 1.05 * real'(p99_off)) begin
      failures++;
      $error("test: namespace 3 p99 %0d cycles in the first run, more than 5%% above %0d", p99_on,
             p99_off);
    end

    // No command of namespace 3 may wait out a hold of domain 0
    if (latency_on[$] > dup_seed / 4) begin
      failures++;
      $error(
          "test: a command of namespace 3 took %0d cycles in the first run, the hold is about %0d",
          latency_on[$], dup_seed);
    end
  endtask

  // Single-chunk unique writes of namespace 1 at `depth`, to fresh LBAs
  task share_writes(int unsigned count, int unsigned depth, longint unsigned first_lba,
                    output cbg_host_cmd cmds[$]);
    cmds.delete();
    for (int i = 0; i < count; i++) begin
      cbg_host_cmd cmd;
      wait_queue_below(1, depth);
      cmd = env.make_write(1, 1, first_lba + i, '{unique_content()});
      env.host.submit(cmd);
      cmds.push_back(cmd);
    end
  endtask

  function void check_early_growth(
      string phase, longint unsigned start_stats[StatCount], longint unsigned end_stats[StatCount],
      longint unsigned early_start, longint unsigned early_end, int unsigned early_start_count,
      int unsigned early_end_count, longint unsigned held, longint unsigned early);
    $display(
        "test: %s, chunk_held grew by %0d, held_cycles by %0d, ct_early by %0d, DOM_CT_EARLY of domain 0 by %0d",
        phase, end_stats[StatChunkHeld] - start_stats[StatChunkHeld],
        end_stats[StatHeldCycles] - start_stats[StatHeldCycles], early_end - early_start,
        early_end_count - early_start_count);
    expect_equal({phase, ", chunk_held growth"},
                 end_stats[StatChunkHeld] - start_stats[StatChunkHeld], held);
    expect_equal({phase, ", ct_early growth"}, early_end - early_start, early);
    expect_equal({phase, ", DOM_CT_EARLY growth"}, early_end_count - early_start_count, early);
  endfunction

  // Domain 0 with share 0 in constant-time mode, a duplicate seed far above
  // its unique mean, and no other traffic. Every chunk would be held, so each
  // passes at once as an early release that adds nothing to held_cycles.
  // With the share back at 16, the next 8 chunks are held until a zero
  // duplicate seed ends their hold, and none of them is early.
  task ct_share_zero();
    int unsigned passing = 32;
    int unsigned kept = 8;
    int unsigned shares[int unsigned];
    cbg_host_cmd cmds[$];
    longint unsigned start_stats[StatCount];
    longint unsigned end_stats[StatCount];
    longint unsigned early_start;
    longint unsigned early_end;
    int unsigned early_start_count;
    int unsigned early_end_count;
    int unsigned events_before;
    logic [31:0] events;
    set_full_rate();
    use_whole_pools();
    env.cfg.dom[0].ct_seed_unique = 256;
    env.cfg.dom[0].ct_seed_dup = 120_000;
    env.cfg.ns[0].const_time = 1;
    env.bring_up(1);
    shares[0] = 0;
    env.fw.write_ct_shares(shares);
    check_ct_shares("share 0");

    // Share 0: every chunk passes
    read_stats(start_stats);
    env.fw.read_stat(cbg_regs_pkg::StatCtEarly, early_start);
    env.fw.read_ct_early(0, early_start_count);
    events_before = ct_early_events();
    share_writes(passing, 4, 0, cmds);
    env.wait_all_done();
    read_stats(end_stats);
    env.fw.read_stat(cbg_regs_pkg::StatCtEarly, early_end);
    env.fw.read_ct_early(0, early_end_count);
    env.fw.read(cbg_regs_pkg::CsrEvents, events);
    $display("test: share 0, mean latency %0.1f cycles of %0d writes", mean_latency(cmds),
             cmds.size());
    foreach (cmds[i]) begin
      if (cmds[i].complete_cycle - cmds[i].submit_cycle > 40_000) begin
        failures++;
        $error("test: share 0, write %0d took %0d cycles, so it was held", i,
               cmds[i].complete_cycle - cmds[i].submit_cycle);
      end
    end
    check_early_growth("share 0", start_stats, end_stats, early_start, early_end, early_start_count,
                       early_end_count, passing, passing);
    expect_equal("share 0, held_cycles growth",
                 end_stats[StatHeldCycles] - start_stats[StatHeldCycles], 0);
    if (ct_early_events() == events_before && !events[cbg_regs_pkg::EvtCtEarly]) begin
      failures++;
      $error("test: share 0, event ct_early was never set");
    end

    // Share 16: the chunks stay until the seed is lowered
    shares[0] = cbg_fw_model::CtShareReset;
    env.fw.write_ct_shares(shares);
    check_ct_shares("share back at its reset value");
    start_stats = end_stats;
    early_start = early_end;
    early_start_count = early_end_count;
    share_writes(kept, kept, passing, cmds);
    repeat (40_000) @(negedge env.host_vif.clk);
    foreach (cmds[i]) begin
      if (cmds[i].done) begin
        failures++;
        $error("test: share 16, write %0d completed after %0d cycles, before its hold ended", i,
               cmds[i].complete_cycle - cmds[i].submit_cycle);
      end
    end
    env.fw.write(dom_reg(0, cbg_regs_pkg::DomCtDup), 0);
    env.wait_all_done();
    read_stats(end_stats);
    env.fw.read_stat(cbg_regs_pkg::StatCtEarly, early_end);
    env.fw.read_ct_early(0, early_end_count);
    check_early_growth("share 16", start_stats, end_stats, early_start, early_end,
                       early_start_count, early_end_count, kept, 0);
    read_back(1, 0, passing + kept);
    env.quiesce_and_check();
  endtask
