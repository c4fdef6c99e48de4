// Constant-time tests in verify mode and with multi-chunk writes, included in
// the body of cbg_top_tests

  // Written by forked threads or kept across calls, so out of the tasks' frames
  cbg_host_cmd paired_unique[$];
  cbg_host_cmd paired_dup[$];

  // Returns 0 for a name that is not one of these tests
  task automatic run_ct_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_constant_time_verify": perf_constant_time_verify();
      "perf_constant_time_multi": perf_constant_time_multi();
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
