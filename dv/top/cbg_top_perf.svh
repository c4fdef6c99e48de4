// Performance tests, included in the body of cbg_top_tests

  localparam real WriteTarget = 21.0;
  localparam real ShareTolerance = 0.05;
  localparam real LatencyGrowthLimit = 0.25;

  bit flood_stop;

  // DRAM at 60 cycles with neither jitter nor back-pressure, flash at full
  // rate, and a host that never back-pressures and uses page-aligned buffers
  function void set_full_rate();
    env.dram.latency = 60;
    env.dram.jitter = 0;
    env.dram.ar_ready_percent = 100;
    env.dram.aw_ready_percent = 100;
    env.dram.w_ready_percent = 100;
    env.flash.full_rate();
    env.host_axi.ar_ready_percent = 100;
    env.host_axi.aw_ready_percent = 100;
    env.host_axi.w_ready_percent = 100;
    env.host_axi.b_ready_percent = 100;
    env.host_axi.msix_ready_percent = 100;
    env.host.zero_offset_percent = 100;
  endfunction

  // Floors plus shared pools take every slot, tag and buffer of the block
  function void use_whole_pools();
    int unsigned slot_floors = 0;
    int unsigned tag_floors = 0;
    int unsigned buf_floors = 0;
    foreach (env.cfg.ns[ns]) begin
      if (!env.cfg.ns[ns].enabled) continue;
      slot_floors += env.cfg.ns[ns].slot_floor;
      tag_floors += env.cfg.ns[ns].tag_floor;
      buf_floors += env.cfg.ns[ns].buf_floor;
    end
    env.cfg.shared_slots = cbg_pkg::CbgCfgFull.NumSlots - env.cfg.admin_reserve - slot_floors;
    env.cfg.shared_tags  = cbg_pkg::CbgCfgFull.NumTags - tag_floors;
    env.cfg.shared_bufs  = cbg_pkg::CbgCfgFull.NumBufs - buf_floors;
  endfunction

  function longint unsigned done_cmds(int unsigned nsid);
    return env.host.completed_cmds.exists(nsid) ? env.host.completed_cmds[nsid] : 0;
  endfunction

  function longint unsigned done_bytes(int unsigned nsid);
    return env.host.completed_bytes.exists(nsid) ? env.host.completed_bytes[nsid] : 0;
  endfunction

  // One queue held at `depth` unique single-chunk writes until flood_stop,
  // walking its own LBA range
  task flood_queue(int unsigned qid, int unsigned nsid, int unsigned depth,
                   longint unsigned first_lba, longint unsigned lbas);
    longint unsigned offset = 0;
    while (!flood_stop) begin
      if (env.host.pending(qid) >= depth) begin
        @(negedge env.host_vif.clk);
        continue;
      end
      env.write_chunks(qid, nsid, first_lba + offset, '{unique_content()});
      offset = (offset + 1) % lbas;
    end
  endtask

  task start_flood(int unsigned first_qid, int unsigned queues, int unsigned nsid,
                   int unsigned depth, longint unsigned lbas_per_queue);
    for (int q = 0; q < queues; q++) begin
      automatic int unsigned index = q;
      fork
        flood_queue(first_qid + index, nsid, depth, lbas_per_queue * index, lbas_per_queue);
      join_none
    end
  endtask

  task wait_done_cmds(int unsigned nsids[$], longint unsigned count);
    forever begin
      longint unsigned total = 0;
      foreach (nsids[i]) total += done_cmds(nsids[i]);
      if (total >= count) break;
      @(negedge env.host_vif.clk);
    end
  endtask

  // Unique 4 KiB writes from 8 queues at depth 32, each on its own CQ. The
  // queues feed namespace 1, or with +perf_namespaces=N the namespaces 1 to N,
  // all in domain 0, with 8/N queues each in SQ order (SQs 1 and 2 feed
  // namespace 1 when N is 4). The window runs from the completion that ends
  // the warm-up to the one that ends the window, counted over all the
  // namespaces, so it holds exactly `window` completions.
  task perf_unique_writes();
    int unsigned namespaces = 1;
    int unsigned per_namespace;
    int unsigned nsids[$];
    longint unsigned warmup = 320;
    longint unsigned window = 384;
    longint unsigned start_cycle;
    longint unsigned cycles;
    real rate;
    void'($value$plusargs("perf_namespaces=%d", namespaces));
    void'($value$plusargs("perf_warmup=%d", warmup));
    void'($value$plusargs("perf_window=%d", window));
    if (!(namespaces inside {1, 2, 4, 8})) begin
      $fatal(1, "test: +perf_namespaces=%0d does not divide 8 queues", namespaces);
    end
    per_namespace = 8 / namespaces;
    set_full_rate();
    for (int ns = 1; ns < namespaces; ns++) begin
      env.cfg.ns[ns].enabled = 1;
      env.cfg.ns[ns].domain  = 0;
    end
    use_whole_pools();
    env.bring_up(8);

    flood_stop = 0;
    for (int ns = 0; ns < namespaces; ns++) begin
      start_flood(1 + per_namespace * ns, per_namespace, ns + 1, 32, 256);
      nsids.push_back(ns + 1);
    end
    wait_done_cmds(nsids, warmup);
    start_cycle = tb_cycle;
    wait_done_cmds(nsids, warmup + window);
    cycles = tb_cycle - start_cycle;
    flood_stop = 1;

    rate = real'(window) * 4096.0 / real'(cycles);
    $display("perf: host reads %s", host_reads());
    $display("perf: unique writes %0.2f bytes per cycle (%0d chunks in %0d cycles after %0d)",
             rate, window, cycles, warmup);
    $display("perf: %s of domain 0, %0d queues each at depth 32, completions %s",
             namespace_names(namespaces), per_namespace, completions_by_namespace(nsids));
    if (rate < WriteTarget) begin
      failures++;
      $error("test: %0.2f bytes per cycle, target at least %0.1f", rate, WriteTarget);
    end
    env.quiesce_and_check();
  endtask

  function string namespace_names(int unsigned namespaces);
    if (namespaces == 1) return "namespace 1";
    return $sformatf("namespaces 1 to %0d", namespaces);
  endfunction

  function string completions_by_namespace(int unsigned nsids[$]);
    string text = "";
    foreach (nsids[i]) begin
      text = {text, i == 0 ? "" : ", ", $sformatf("%0d", done_cmds(nsids[i]))};
    end
    return text;
  endfunction

  // Four namespaces weighted 8:4:2:1 in every arbiter, each fed by two queues
  // at depth 32. Shares are of the write bytes completed in the window.
  task perf_fairness(bit split_domains);
    int unsigned weights[4] = '{8, 4, 2, 1};
    int unsigned weight_sum = 15;
    longint unsigned warmup = 320;
    int unsigned window = 100_000;
    longint unsigned start_bytes[4];
    longint unsigned bytes[4];
    longint unsigned total = 0;
    void'($value$plusargs("perf_warmup=%d", warmup));
    void'($value$plusargs("perf_window=%d", window));
    set_full_rate();
    foreach (weights[ns]) begin
      cbg_ns_setup setup = env.cfg.ns[ns];
      setup.enabled = 1;
      setup.domain = split_domains ? ns : 0;
      setup.dispatch_weight = weights[ns];
      setup.sha_weight = weights[ns];
      setup.backend_weight = weights[ns];
      if (split_domains) begin
        env.cfg.dom[ns].sha_weight = weights[ns];
        env.cfg.dom[ns].backend_weight = weights[ns];
      end
    end
    use_whole_pools();
    env.bring_up(8);

    flood_stop = 0;
    foreach (weights[ns]) start_flood(1 + 2 * ns, 2, ns + 1, 32, 1024);
    wait_done_cmds('{1, 2, 3, 4}, warmup);
    foreach (weights[ns]) start_bytes[ns] = done_bytes(ns + 1);
    repeat (window) @(negedge env.host_vif.clk);
    foreach (weights[ns]) begin
      bytes[ns] = done_bytes(ns + 1) - start_bytes[ns];
      total += bytes[ns];
    end
    flood_stop = 1;

    $display("perf: %s, %0d cycles after %0d completions, %0.2f bytes per cycle in all",
             split_domains ? "four domains" : "one domain", window, warmup,
             real'(total) / real'(window));
    foreach (weights[ns]) begin
      real share = total == 0 ? 0.0 : real'(bytes[ns]) / real'(total);
      real expected = real'(weights[ns]) / real'(weight_sum);
      real error = (share - expected) / expected;
      $display("perf: namespace %0d weight %0d share %0.4f expected %0.4f (%0.1f%%, %0d chunks)",
               ns + 1, weights[ns], share, expected, 100.0 * error, bytes[ns] / 4096);
      if (error > ShareTolerance || error < -ShareTolerance) begin
        failures++;
        $error("test: namespace %0d share %0.4f is not within 5%% of %0.4f", ns + 1, share,
               expected);
      end
    end
    env.quiesce_and_check();
  endtask

  // Commands of the last timed_reads and the host address of each one's SQE
  cbg_host_cmd timed_cmds[$];
  longint unsigned timed_sqe_addrs[$];

  // Reads of one chunk each at depth 4 on queue 1; returns their latencies
  task timed_reads(int unsigned count, longint unsigned chunks, output longint unsigned latency[$]);
    cbg_host_cmd cmds[$];
    latency.delete();
    timed_sqe_addrs.delete();
    for (int i = 0; i < count; i++) begin
      cbg_host_cmd cmd;
      while (env.host.pending(1) >= 4) @(negedge env.host_vif.clk);
      cmd = env.make_read(1, 1, 64'(env.rng.range(0, int'(chunks) - 1)), 1);
      timed_sqe_addrs.push_back(env.host.sqs[1].base + 64 * env.host.sqs[1].tail);
      env.host.submit(cmd);
      cmds.push_back(cmd);
    end
    while (env.host.pending(1) > 0) @(negedge env.host_vif.clk);
    foreach (cmds[i]) latency.push_back(cmds[i].complete_cycle - cmds[i].submit_cycle);
    timed_cmds = cmds;
  endtask

  function void clear_fetch_log();
    env.host_axi.fetches.delete();
    env.host_axi.fetch_beats.delete();
    env.host_axi.fetch_beat_arrivals.delete();
    env.host_axi.fetch_beat_addrs.delete();
  endfunction

  // Cycles from each timed read's submission to the arrival of its SQE at
  // the block, from the fetch beats that the host logged meanwhile. A read
  // whose SQE was not seen counts as a failure.
  function void sqe_latencies(output longint unsigned latency[$]);
    latency.delete();
    foreach (timed_cmds[i]) begin
      longint unsigned arrival = 0;
      foreach (env.host_axi.fetch_beat_addrs[b]) begin
        if (env.host_axi.fetch_beat_addrs[b] == timed_sqe_addrs[i] &&
            env.host_axi.fetch_beat_arrivals[b] >= timed_cmds[i].submit_cycle) begin
          arrival = env.host_axi.fetch_beat_arrivals[b];
          break;
        end
      end
      if (arrival == 0) begin
        failures++;
        $error("test: SQE of read %0d at %h not seen at the host port", i, timed_sqe_addrs[i]);
      end else begin
        latency.push_back(arrival - timed_cmds[i].submit_cycle);
      end
    end
  endfunction

  function longint unsigned percentile99(longint unsigned values[$]);
    longint unsigned sorted[$] = values;
    int unsigned rank;
    if (values.size() == 0) return 0;
    sorted.sort();
    rank = (99 * sorted.size() + 99) / 100;
    return sorted[rank-1];
  endfunction

  // Namespace 1 (domain 0) reads at depth 4, alone and then while namespace 3
  // (domain 1) floods unique writes from one queue at depth 128
  task perf_read_isolation();
    int unsigned reads = 500;
    longint unsigned flood_warmup = 256;
    longint unsigned chunks = 64;
    longint unsigned latency[$];
    longint unsigned alone;
    longint unsigned flooded;
    longint unsigned flood_start;
    real growth;
    void'($value$plusargs("perf_reads=%d", reads));
    set_full_rate();
    use_whole_pools();
    env.io_entries = 256;
    env.bring_up(2);

    // Data to read
    for (longint unsigned lba = 0; lba < chunks; lba += 4) begin
      env.write_chunks(1, 1, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.quiesce_and_check();

    timed_reads(reads, chunks, latency);
    alone = percentile99(latency);

    flood_stop = 0;
    start_flood(2, 1, 3, 128, 2048);
    flood_start = done_cmds(3);
    wait_done_cmds('{3}, flood_start + flood_warmup);
    flood_start = done_cmds(3);
    timed_reads(reads, chunks, latency);
    flooded = percentile99(latency);
    flood_stop = 1;

    growth = (real'(flooded) - real'(alone)) / real'(alone);
    $display(
        "perf: read p99 %0d cycles alone, %0d cycles under the flood (%0.1f%% growth, %0d reads each, %0d flood writes meanwhile)",
        alone, flooded, 100.0 * growth, reads, done_cmds(3) - flood_start);
    $display("perf: host reads %s", host_reads());
    if (growth > LatencyGrowthLimit) begin
      failures++;
      $error("test: read p99 grew %0.1f%%, target at most 25%%", 100.0 * growth);
    end
    env.quiesce_and_check();
  endtask

  function string cycles_text(int unsigned low, int unsigned high);
    if (low == high) return $sformatf("%0d cycles", low);
    return $sformatf("%0d to %0d cycles", low, high);
  endfunction

  function string host_reads();
    string order = env.host_axi.in_order ? "in order" : "reordered across IDs";
    string latency = cycles_text(env.host_axi.latency_min, env.host_axi.latency_max);
    if (env.host_axi.read_latency_set) begin
      return {order, " after ",
              cycles_text(env.host_axi.read_latency_min, env.host_axi.read_latency_max),
              ", write responses after ", latency};
    end
    return {order, " after ", latency};
  endfunction

  // The read-isolation target with a host that answers reads in the order
  // it took their addresses, one beat a cycle, after a fixed latency (100
  // cycles unless +host_latency says otherwise, or for reads alone
  // +host_read_latency). Namespace 1 (domain 0)
  // reads at depth 4 on SQ 1, alone and then while namespace 2 (domain 1,
  // slot floor 160) floods unique writes at depth 32 on each of SQs 2 to 5,
  // which it has done for 25,000 cycles when the reads start. Flash commands
  // take 60 cycles here.
  task perf_read_isolation_in_order();
    int unsigned reads = 150;
    int unsigned host_latency = 100;
    longint unsigned flood_cycles = 25_000;
    longint unsigned chunks = 64;
    longint unsigned latency[$];
    longint unsigned sqe_latency[$];
    longint unsigned alone;
    longint unsigned flooded;
    longint unsigned sqe_alone;
    longint unsigned sqe_flooded;
    longint unsigned flood_start_bytes;
    longint unsigned warmup_bytes;
    longint unsigned reads_start_cycle;
    longint unsigned reads_cycles;
    longint unsigned reads_bytes;
    real growth;
    void'($value$plusargs("perf_reads=%d", reads));
    void'($value$plusargs("host_latency=%d", host_latency));
    set_full_rate();
    env.flash.latency_min = 60;
    env.flash.latency_max = 60;
    env.host_axi.set_read_order("in_order");
    if (!env.host_axi.read_latency_set) env.host_axi.set_latency(host_latency);
    env.cfg.ns[1].domain = 1;
    env.cfg.ns[1].slot_floor = 160;
    env.cfg.ns[2].enabled = 0;
    use_whole_pools();
    env.bring_up(5);

    // Data to read
    for (longint unsigned lba = 0; lba < chunks; lba += 4) begin
      env.write_chunks(1, 1, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.quiesce_and_check();

    clear_fetch_log();
    env.host_axi.log_fetches = 1;
    timed_reads(reads, chunks, latency);
    alone = percentile99(latency);
    sqe_latencies(sqe_latency);
    sqe_alone = percentile99(sqe_latency);

    flood_stop = 0;
    flood_start_bytes = done_bytes(2);
    start_flood(2, 4, 2, 32, 512);
    repeat (flood_cycles) @(negedge env.host_vif.clk);
    warmup_bytes = done_bytes(2) - flood_start_bytes;
    clear_fetch_log();
    reads_start_cycle = tb_cycle;
    reads_bytes = done_bytes(2);
    timed_reads(reads, chunks, latency);
    reads_cycles = tb_cycle - reads_start_cycle;
    reads_bytes = done_bytes(2) - reads_bytes;
    flooded = percentile99(latency);
    sqe_latencies(sqe_latency);
    sqe_flooded = percentile99(sqe_latency);
    flood_stop = 1;
    env.host_axi.log_fetches = 0;
    clear_fetch_log();

    growth = (real'(flooded) - real'(alone)) / real'(alone);
    $display("perf: host reads %s", host_reads());
    $display(
        "perf: read p99 %0d cycles alone, %0d cycles under the flood (%0.1f%% growth, %0d reads each)",
        alone, flooded, 100.0 * growth, reads);
    $display("perf: submission to SQE arrival p99 %0d cycles alone, %0d cycles under the flood",
             sqe_alone, sqe_flooded);
    $display(
        "perf: flood %0.2f bytes per cycle over its first %0d cycles, %0.2f bytes per cycle during the flooded reads (%0d writes in %0d cycles)",
        real'(warmup_bytes) / real'(flood_cycles), flood_cycles,
        real'(reads_bytes) / real'(reads_cycles), reads_bytes / 4096, reads_cycles);
    if (growth > LatencyGrowthLimit) begin
      failures++;
      $error("test: read p99 grew %0.1f%%, target at most 25%%", 100.0 * growth);
    end
    env.quiesce_and_check();
  endtask
