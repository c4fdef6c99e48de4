// SGL addressing tests, included in the body of cbg_top_tests

// Returns 0 for a name that is not one of these tests
task automatic run_sgl_test(string name, output bit found);
  string names[$] = '{
      "sgl_random",
      "sgl_loop_lists",
      "sgl_isolation",
      "sgl_dsm_split_ranges",
      "sgl_early_error",
      "sgl_list_rewrite",
      "sgl_psdt_opcodes",
      "sgl_list_errors",
      "sgl_bucket_reads",
      "perf_unique_writes_sgl",
      "perf_unique_writes_sgl_32k"
  };
  found = 1'b0;
  foreach (names[i]) if (names[i] == name) found = 1'b1;
  if (!found) return;

  // A check that cannot run fails
  if (!env.cfg.sgl) begin
    failures++;
    $error("test: %s needs the block built with SGL (Cfg.Sgl = 1)", name);
    return;
  end
  env.host.check_targets = 1;
  case (name)
    "sgl_random": sgl_random();
    "sgl_loop_lists": sgl_loop_lists();
    "sgl_isolation": sgl_isolation();
    "sgl_dsm_split_ranges": sgl_dsm_split_ranges();
    "sgl_early_error": sgl_early_error();
    "sgl_list_rewrite": sgl_list_rewrite();
    "sgl_psdt_opcodes": sgl_psdt_opcodes();
    "sgl_list_errors": sgl_list_errors();
    "sgl_bucket_reads": sgl_bucket_reads();
    "perf_unique_writes_sgl": perf_unique_writes_sgl();
    "perf_unique_writes_sgl_32k": perf_unique_writes_sgl_32k();
    default: found = 1'b0;
  endcase
endtask

// Helpers
function int unsigned status_count(cbg_pkg::status_t status);
  return env.sb.status_seen.exists(status) ? env.sb.status_seen[status] : 0;
endfunction

function cbg_host_cmd as_sgl(cbg_host_cmd cmd, string shape = "");
  cmd.psdt = env.rng.chance(50) ? 2'd1 : 2'd2;
  cmd.sgl_shape = shape;
  return cmd;
endfunction

function cbg_host_cmd sector_read(int unsigned qid, int unsigned nsid, longint unsigned slba,
                                  int unsigned sectors);
  cbg_host_cmd cmd = new();
  cmd.sqid = qid;
  cmd.opcode = cbg_pkg::OpcRead;
  cmd.nsid = nsid;
  cmd.slba = slba;
  cmd.nlb = sectors - 1;
  cmd.lba_bytes = 512;
  cmd.bytes = 512 * sectors;
  return cmd;
endfunction

// Fresh sectors merged into the settled content of their chunks. The
// caller keeps every other write off these chunks until it completes.
function cbg_host_cmd sector_write(int unsigned qid, int unsigned nsid, longint unsigned slba,
                                   int unsigned sectors);
  cbg_host_cmd cmd = sector_read(qid, nsid, slba, sectors);
  cmd.opcode = cbg_pkg::OpcWrite;
  for (longint unsigned chunk = slba / 8; chunk <= (slba + sectors - 1) / 8; chunk++) begin
    content_t options[$];
    content_t merged;
    env.store.candidates(nsid - 1, chunk, tb_cycle, tb_cycle, options);
    merged = options[0];
    for (longint unsigned sector = chunk * 8; sector < chunk * 8 + 8; sector++) begin
      if (sector >= slba && sector < slba + sectors) begin
        merged[(sector%8)*32+:32] = {env.fresh_value(), 3'(sector % 8)} + 32'h3000_0000;
      end
    end
    cmd.content.push_back(merged);
  end
  return cmd;
endfunction

function void plan(cbg_host_cmd cmd, longint unsigned lengths[$], bit buckets[$],
                   int unsigned per_segment);
  cmd.plan_lengths = lengths;
  cmd.plan_buckets = buckets;
  cmd.plan_per_segment = per_segment;
  if (cmd.psdt == 0) cmd.psdt = 2'd1;
endfunction

task sgl_read_back(int unsigned nsid, longint unsigned first, longint unsigned count,
                   int unsigned sqid = 1);
  for (longint unsigned lba = first; lba < first + count; lba += 4) begin
    int unsigned chunks = (first + count - lba) < 4 ? int'(first + count - lba) : 4;
    env.host.submit(as_sgl(env.make_read(sqid, nsid, lba, chunks)));
  end
endtask

task write_region(int unsigned nsid, longint unsigned first, longint unsigned count,
                  int unsigned sqid = 1);
  for (longint unsigned lba = first; lba < first + count; lba += 4) begin
    content_t contents[$];
    for (longint unsigned c = lba; c < lba + 4 && c < first + count; c++)
    contents.push_back(unique_content());
    env.write_chunks(sqid, nsid, lba, contents);
  end
endtask

// Mixed PRP and SGL traffic on three 4 KiB namespaces, with sector reads
// and writes through SGL on a 512-byte namespace beside it
task sgl_random();
  int unsigned running;
  env.dram.jitter = 30;
  env.dram.ar_ready_percent = 80;
  env.host_axi.ar_ready_percent = 70;
  env.host_axi.w_ready_percent = 70;
  env.host_axi.b_ready_percent = 80;
  env.flash.cmd_ready_percent = 70;
  env.host.doorbell_batch_percent = 20;
  env.host.sgl_tiny_percent = 25;
  env.host.sgl_zero_percent = 8;
  env.host.sgl_bucket_percent = 15;
  env.cfg.ns[3].enabled = 1;
  env.cfg.ns[3].lba_4k = 0;
  env.cfg.ns[3].size_lbas = 8 * 128;
  env.cfg.ns[3].domain = 2;
  env.sgl_percent = 60;
  env.bring_up(4);
  for (int round = 0; round < 2; round++) begin
    running = 2;
    fork
      begin
        env.random_traffic(36, 12, 55, 3, 30, 128, 4);
        running--;
      end
      begin
        sector_traffic(4, 4, 48);
        running--;
      end
    join_none
    wait (running == 0);
    env.quiesce_and_check();
  end
  sgl_read_back(1, 0, 128);
  for (longint unsigned lba = 0; lba < 8 * 32; lba += 32)
    env.host.submit(as_sgl(sector_read(2, 4, lba, 32)));
  env.quiesce_and_check();
  $display(
      "cover: %0d SGL blocks, %0d Bit Buckets, %0d zero-length blocks, %0d segments, %0d blocks across a page",
      env.host.sgl_blocks, env.host.sgl_buckets, env.host.sgl_zero_blocks, env.host.sgl_segments,
      env.host.sgl_straddles);
  expect_true("no SGL command was sent", env.sb.sgl_commands > 100);
  expect_true("no Bit Bucket was read", env.host.sgl_buckets > 0);
  expect_true("no zero-length block was sent", env.host.sgl_zero_blocks > 0);
  expect_true("no block crossed a page", env.host.sgl_straddles > 0);
endtask

// Sector writes and reads on one queue of a 512-byte namespace, each write
// completed before the next so that its merge is known
task sector_traffic(int unsigned qid, int unsigned nsid, int unsigned commands);
  cbg_rng local_rng = env.rng.fork_child();
  longint unsigned sectors_total = env.cfg.ns[nsid-1].size_lbas / 4;
  for (int i = 0; i < commands; i++) begin
    int unsigned sectors = local_rng.range(1, 24);
    longint unsigned slba = local_rng.range(0, int'(sectors_total) - sectors);
    cbg_host_cmd cmd;
    if (local_rng.chance(50)) begin
      cmd = sector_write(qid, nsid, slba, sectors);
      if (local_rng.chance(75)) void'(as_sgl(cmd));
      env.host.submit(cmd);
      while (!cmd.done) @(negedge env.host_vif.clk);
    end else begin
      cmd = sector_read(qid, nsid, slba, sectors);
      if (local_rng.chance(75)) void'(as_sgl(cmd));
      env.host.submit(cmd);
    end
  end
endtask

// List that runs `lead` bytes of Data Blocks and then loops (a segment
// that points back to itself, or to a second one that points back) or
// takes `zeros` zero-length Data Blocks before the rest of the transfer
function void build_trap(cbg_host_cmd cmd, longint unsigned lead, int unsigned zeros,
                         int unsigned pair);
  logic [127:0] head[$];
  logic [127:0] tail[$];
  logic [127:0] pointer;
  longint unsigned xfer = env.host.transfer_bytes(cmd);
  if (cmd.psdt == 0) cmd.psdt = 2'd2;
  env.host.begin_sgl(cmd);
  for (longint unsigned position = 0; position < lead; position += 1024) begin
    longint unsigned length = lead - position < 1024 ? lead - position : 1024;
    longint unsigned addr = env.host.arena_alloc(cmd, length, 4);
    head.push_back(cbg_sgl_ref::make(cbg_pkg::SglDataBlock, addr, length));
    cmd.add_extent(addr, length, 0);
    cmd.blocks.push_back(cbg_host_range::of(addr, length));
  end

  if (zeros == 0 && pair == 2) begin
    longint unsigned trap = env.host.arena_alloc(cmd, 16, 16);
    env.host.write_desc(trap, cbg_sgl_ref::make(cbg_pkg::SglSegment, trap, 16));
    cmd.segments.push_back(cbg_host_range::of(trap, 16));
    if (xfer > lead) cmd.add_extent(0, xfer - lead, 1);
    pointer = cbg_sgl_ref::make(cbg_pkg::SglSegment, trap, 16);
  end else if (zeros == 0) begin
    longint unsigned trap = env.host.arena_alloc(cmd, 32, 16);
    longint unsigned other = pair == 1 ? env.host.arena_alloc(cmd, 32, 16) : trap;
    env.host.write_desc(trap, cbg_sgl_ref::make(cbg_pkg::SglDataBlock, 0, 0));
    env.host.write_desc(trap + 16, cbg_sgl_ref::make(cbg_pkg::SglSegment, other, 32));
    if (pair == 1) begin
      env.host.write_desc(other, cbg_sgl_ref::make(cbg_pkg::SglDataBlock, 0, 0));
      env.host.write_desc(other + 16, cbg_sgl_ref::make(cbg_pkg::SglSegment, trap, 32));
    end
    cmd.segments.push_back(cbg_host_range::of(trap, 32));
    if (pair == 1) cmd.segments.push_back(cbg_host_range::of(other, 32));
    if (xfer > lead) cmd.add_extent(0, xfer - lead, 1);
    pointer = cbg_sgl_ref::make(cbg_pkg::SglSegment, trap, 32);
  end else begin
    longint unsigned next_addr;
    longint unsigned next_length;
    logic [3:0] next_kind = cbg_pkg::SglLastSegment;
    int unsigned left = zeros;
    for (longint unsigned position = lead; position < xfer; position += 1024) begin
      longint unsigned length = xfer - position < 1024 ? xfer - position : 1024;
      longint unsigned addr = env.host.arena_alloc(cmd, length, 4);
      tail.push_back(cbg_sgl_ref::make(cbg_pkg::SglDataBlock, addr, length));
      cmd.add_extent(addr, length, 0);
      cmd.blocks.push_back(cbg_host_range::of(addr, length));
    end
    next_length = 16 * tail.size();
    next_addr   = env.host.arena_alloc(cmd, next_length, 16);
    foreach (tail[i]) env.host.write_desc(next_addr + 16 * i, tail[i]);
    cmd.segments.push_back(cbg_host_range::of(next_addr, next_length));

    // Zero-length runs are chained back to front
    while (left > 0) begin
      int unsigned count = left < 255 ? left : 255;
      longint unsigned addr = env.host.arena_alloc(cmd, 16 * (count + 1), 16);
      for (int i = 0; i < count; i++) begin
        env.host.write_desc(addr + 16 * i, cbg_sgl_ref::make(cbg_pkg::SglDataBlock, 0, 0));
      end
      env.host.write_desc(addr + 16 * count, cbg_sgl_ref::make(next_kind, next_addr, next_length));
      cmd.segments.push_back(cbg_host_range::of(addr, 16 * (count + 1)));
      next_addr   = addr;
      next_length = 16 * (count + 1);
      next_kind   = cbg_pkg::SglSegment;
      left -= count;
    end
    pointer = cbg_sgl_ref::make(next_kind, next_addr, next_length);
  end

  if (head.size() == 0) begin
    cmd.sgl1 = pointer;
  end else begin
    longint unsigned first = env.host.arena_alloc(cmd, 16 * (head.size() + 1), 16);
    foreach (head[i]) env.host.write_desc(first + 16 * i, head[i]);
    env.host.write_desc(first + 16 * head.size(), pointer);
    cmd.segments.push_back(cbg_host_range::of(first, 16 * (head.size() + 1)));
    cmd.sgl1 = cbg_sgl_ref::make(cbg_pkg::SglSegment, first, 16 * (head.size() + 1));
  end
  cmd.sgl_summary = zeros == 0 ? (pair == 2 ? "bare loop" : pair == 1 ? "two-segment loop" : "loop") :
        $sformatf("%0d zero-length blocks", zeros);
  env.host.end_sgl(cmd);
endfunction

// Looping and byte-free lists end with Invalid Number of SGL Descriptors,
// found at task creation or at data time, while other traffic goes on.
// Each case: write, chunks, bytes before the trap, zero-length blocks (0
// for a loop) and the loop's kind (1 over two segments, 2 a segment that
// holds only its own pointer). Case i runs alone in namespace i + 1.
task sgl_loop_lists();
  cbg_host_cmd traps[$];
  int unsigned running = 1;
  bit writes[10] = '{0, 1, 1, 1, 1, 0, 1, 0, 0, 1};
  int unsigned chunk_counts[10] = '{1, 1, 3, 3, 3, 2, 2, 3, 1, 2};
  longint unsigned befores[10] = '{0, 2048, 6144, 5120, 5120, 5120, 0, 9216, 0, 2048};
  int unsigned zero_runs[10] = '{0, 0, 0, 2200, 7000, 0, 0, 3000, 0, 0};
  int unsigned pairs[10] = '{0, 0, 0, 0, 0, 1, 1, 0, 1, 2};

  // Every pass through a loop is a host round trip, so a walk reaches its
  // bound only after up to 4,000 list reads (about 300,000 cycles)
  env.quiesce_timeout = 1_500_000;
  for (int ns = 0; ns < 11; ns++) env.cfg.ns[ns].enabled = 1;
  env.bring_up(2);
  for (int nsid = 1; nsid <= 10; nsid++) write_region(nsid, 0, 4);
  env.quiesce_and_check();
  fork
    begin
      for (int i = 0; i < 24; i++) begin
        while (env.host.pending(2) >= 8) @(negedge env.host_vif.clk);
        if (i % 2 == 0) env.host.submit(as_sgl(env.make_write(2, 11, i, '{unique_content()})));
        else env.host.submit(as_sgl(env.make_read(2, 11, i - 1, 2)));
      end
      running--;
    end
  join_none
  foreach (writes[i]) begin
    cbg_host_cmd cmd;
    if (writes[i]) begin
      content_t contents[$];
      for (int c = 0; c < chunk_counts[i]; c++) contents.push_back(unique_content());
      cmd = env.make_write(1, i + 1, 0, contents);
    end else begin
      cmd = env.make_read(1, i + 1, 0, chunk_counts[i]);
    end
    build_trap(cmd, befores[i], zero_runs[i], pairs[i]);
    env.host.submit(cmd);
    traps.push_back(cmd);
  end
  wait (running == 0);
  env.wait_all_done();
  foreach (traps[i]) begin
    $display("test: %s ended after %0d cycles", traps[i].describe(),
             traps[i].complete_cycle - traps[i].submit_cycle);
    expect_equal($sformatf("status of %s", traps[i].describe()), traps[i].status,
                 traps[i].expected[0]);
  end
  expect_equal("Invalid Number of SGL Descriptors completions", status_count(
               cbg_pkg::StsInvalidSglCount), $size(writes));
  env.quiesce_and_check();
  for (int nsid = 1; nsid <= 10; nsid++) sgl_read_back(nsid, 0, 4);
  env.quiesce_and_check();
endtask

// Reads of one 4 KiB chunk through a Data Block at depth 4 on queue 1,
// drawing their LBAs from `seed`; returns their latencies
task sgl_timed_reads(int unsigned count, longint unsigned chunks, longint unsigned seed, bit prp,
                     output longint unsigned latency[$]);
  cbg_rng picks = new(seed);
  cbg_host_cmd cmds[$];
  latency.delete();
  for (int i = 0; i < count; i++) begin
    cbg_host_cmd cmd;
    while (env.host.pending(1) >= 4) @(negedge env.host_vif.clk);
    cmd = env.make_read(1, 1, 64'(picks.range(0, int'(chunks) - 1)), 1);
    if (!prp) void'(as_sgl(cmd, "data_block"));
    env.host.submit(cmd);
    cmds.push_back(cmd);
  end
  while (env.host.pending(1) > 0) @(negedge env.host_vif.clk);
  foreach (cmds[i]) latency.push_back(cmds[i].complete_cycle - cmds[i].submit_cycle);
endtask

// One queue of `nsid` held at `depth` commands of 1 to 2 chunks through
// lists of one 64-byte Data Block per segment, until flood_stop
task list_load(int unsigned qid, int unsigned nsid, int unsigned depth, bit write,
               longint unsigned span);
  cbg_rng local_rng = env.rng.fork_child();
  while (!flood_stop) begin
    int unsigned chunks = local_rng.range(1, 2);
    longint unsigned lba = local_rng.range(0, int'(span) - 2);
    cbg_host_cmd cmd;
    if (env.host.pending(qid) >= depth) begin
      @(negedge env.host_vif.clk);
      continue;
    end
    if (write) begin
      content_t contents[$];
      for (int c = 0; c < chunks; c++) contents.push_back(unique_content());
      cmd = env.make_write(qid, nsid, lba, contents);
    end else begin
      cmd = env.make_read(qid, nsid, lba, chunks);
    end
    env.host.submit(as_sgl(cmd, "one_per_segment"));
  end
endtask

// S2: namespace 1 reads 4 KiB at depth 4, alone and then while namespace 3
// (domain 1) is held at 32 commands that read (queue 2) and write (queue 3)
// through lists of one 64-byte Data Block per segment. The load is in flight
// before the reader starts and until its last read completes, and the
// reader's p99 may grow at most 25%.
task sgl_isolation();
  int unsigned reads = 300;
  int unsigned load_depth = 32;
  int unsigned load_warmup = 32;
  longint unsigned chunks = 64;
  longint unsigned seed = env.rng.next();
  longint unsigned latency[$];
  longint unsigned alone;
  longint unsigned loaded;
  longint unsigned load_start;
  longint unsigned load_done;
  longint unsigned window_start;
  longint unsigned window_cycles;
  int unsigned load_low = load_depth;
  int unsigned load_reads = 0;
  bit window_open;
  real growth;
  void'($value$plusargs("perf_reads=%d", reads));
  set_full_rate();
  use_whole_pools();
  env.host.sgl_excess_percent = 0;
  env.bring_up(3);
  write_region(1, 0, chunks);
  env.quiesce_and_check();

  sgl_timed_reads(reads, chunks, seed, 0, latency);
  alone = percentile99(latency);

  // Load up to depth and past its first completions
  flood_stop = 0;
  load_start = done_cmds(3);
  fork
    list_load(2, 3, load_depth / 2, 0, 512);
    list_load(3, 3, load_depth / 2, 1, 512);
  join_none
  wait_done_cmds('{3}, load_start + load_warmup);

  // Fewest load commands in flight while the reader runs
  window_open = 1;
  fork
    while (window_open) begin
      int unsigned in_flight = env.host.pending(2) + env.host.pending(3);
      if (in_flight < load_low) load_low = in_flight;
      @(negedge env.host_vif.clk);
    end
  join_none
  load_start = done_cmds(3);
  window_start = tb_cycle;
  env.host_axi.log_reads = 1;
  sgl_timed_reads(reads, chunks, seed, 0, latency);
  window_cycles = tb_cycle - window_start;
  load_done = done_cmds(3) - load_start;
  window_open = 0;
  flood_stop = 1;
  loaded = percentile99(latency);

  // The reader's data goes to the host as writes, so every host read on a
  // data ID in the window is a list or write-data read of the load
  env.host_axi.log_reads = 0;
  foreach (env.host_axi.read_log[i]) if (env.host_axi.read_log[i].id < 128) load_reads++;
  env.host_axi.read_log.delete();

  growth = (real'(loaded) - real'(alone)) / real'(alone);
  $display(
      "perf: SGL read p99 %0d cycles alone, %0d cycles beside the list load (%0.1f%% growth), p99 is latency %0d of %0d in order",
      alone, loaded, 100.0 * growth, (99 * latency.size() + 99) / 100, latency.size());
  $display(
      "perf: list load completed %0d commands and %0d host reads in the reader's %0d cycles, at least %0d of %0d commands in flight throughout",
      load_done, load_reads, window_cycles, load_low, load_depth);

  // The load must be there for the whole window, or the bound shows nothing
  expect_true("the list load completed no command beside the reader", load_done > 0);
  expect_true($sformatf("the list load fell to %0d commands in flight", load_low),
              load_low >= load_depth / 2);
  if (growth > LatencyGrowthLimit) begin
    failures++;
    $error("test: read p99 grew %0.1f%%, target at most 25%%", 100.0 * growth);
  end
  env.quiesce_and_check();
endtask

// Deallocate through an SGL range list whose ranges are split over Data
// Blocks of 4 to 12 bytes
function cbg_host_cmd make_sgl_dsm(int unsigned sqid, int unsigned nsid, longint unsigned slbas[$],
                                   int unsigned lengths[$]);
  cbg_host_cmd cmd = env.make_dsm(sqid, nsid, slbas, lengths);
  longint unsigned pieces[$];
  bit buckets[$];
  longint unsigned left = 16 * slbas.size();
  env.mem.free_page(cmd.prp1);
  while (left > 0) begin
    longint unsigned piece = 4 * env.rng.range(1, 3);
    if (piece > left) piece = left;
    pieces.push_back(piece);
    buckets.push_back(0);
    left -= piece;
  end
  cmd.psdt = env.rng.chance(50) ? 2'd1 : 2'd2;
  plan(cmd, pieces, buckets, env.rng.range(3, 8));
  env.host.build_sgl(cmd, 16 * slbas.size(), 1);
  foreach (slbas[i]) begin
    env.host.put_transfer(cmd, 16 * i, {slbas[i], 32'(lengths[i]), 32'd0}, 16);
  end
  return cmd;
endfunction

// S4: deallocates over SGL in namespace 1 beside PRP deallocates in
// namespace 2, each with several ranges
task sgl_dsm_split_ranges();
  int unsigned expected_used = 0;
  env.bring_up(2);
  write_region(1, 0, 64);
  write_region(2, 0, 64, 2);
  env.quiesce_and_check();
  expected_used = 128;
  for (int round = 0; round < 4; round++) begin
    longint unsigned slbas[$];
    int unsigned lengths[$];
    longint unsigned other_slbas[$];
    int unsigned other_lengths[$];
    for (int r = 0; r < 3; r++) begin
      slbas.push_back(16 * round + 5 * r);
      lengths.push_back(r == 1 ? 3 : 2);
      other_slbas.push_back(16 * round + 4 * r + 1);
      other_lengths.push_back(2);
    end
    env.host.submit(make_sgl_dsm(1, 1, slbas, lengths));
    env.host.submit(env.make_dsm(2, 2, other_slbas, other_lengths));
    expected_used -= 7 + 6;
    env.wait_all_done();
  end
  env.quiesce_and_check();
  expect_equal("used blocks after the deallocates", used_blocks(), expected_used);
  sgl_read_back(1, 0, 64);
  read_back(2, 0, 64, 2);
  env.quiesce_and_check();
endtask

// Fault in the first beat of a command's first segment, with the beats
// after it slow to return
function void slow_after_first_beat(cbg_host_cmd cmd);
  longint unsigned start = cmd.segments[0].addr;
  longint unsigned stop = start + cmd.segments[0].length;
  if (stop > (start & ~64'd63) + 64) begin
    env.host_axi.slow_low.push_back((start & ~64'd63) + 64);
    env.host_axi.slow_high.push_back(stop - 1);
  end
endfunction

// S7: a list error found early while a later list beat is slow. Every
// list read issued for a command must return before its CQE is written.
task sgl_early_error();
  cbg_host_cmd cmds[$];
  int unsigned slow_covered = 0;
  int unsigned reads_covered = 0;
  env.host_axi.log_reads = 1;
  env.host_axi.slow_latency = 2500;
  env.bring_up(2);
  write_region(1, 0, 96);
  env.quiesce_and_check();
  for (int i = 0; i < 24; i++) begin
    int unsigned chunks = i % 3 == 2 ? 3 : 1;
    longint unsigned lengths[$];
    bit buckets[$];
    cbg_host_cmd cmd;
    if (i % 2 == 0) begin
      content_t contents[$];
      for (int c = 0; c < chunks; c++) contents.push_back(unique_content());
      cmd = env.make_write(1 + i % 2, 1, 4 * i, contents);
    end else begin
      cmd = env.make_read(1 + i % 2, 1, 4 * i, chunks);
    end
    for (int b = 0; b < 16 * chunks; b++) begin
      lengths.push_back(256);
      buckets.push_back(0);
    end
    cmd.psdt = 2'd1;
    plan(cmd, lengths, buckets, 12);
    env.host.build_sgl(cmd, cmd.bytes, cmd.is_write());

    // The fault: a granularity error, a type error or a read error on the
    // first beat; every fourth command has none
    case (i % 4)
      0:
      env.host.write_desc(cmd.segments[0].addr + 16, cbg_sgl_ref::make(
                          cbg_pkg::SglDataBlock, cmd.blocks[1].addr, 258));
      1: env.host.write_desc(cmd.segments[0].addr, cbg_sgl_ref::make(4'h7, 0, 256));
      2: begin
        env.host_axi.error_low.push_back(cmd.segments[0].addr & ~64'd63);
        env.host_axi.error_high.push_back((cmd.segments[0].addr & ~64'd63) + 63);
      end
      default: ;
    endcase
    slow_after_first_beat(cmd);
    env.host.submit(cmd);
    cmds.push_back(cmd);
  end
  env.wait_all_done();
  env.host_axi.error_low.delete();
  env.host_axi.error_high.delete();
  env.host_axi.slow_low.delete();
  env.host_axi.slow_high.delete();

  foreach (cmds[i]) begin
    cbg_host_cmd cmd = cmds[i];
    expect_true($sformatf("%s: no CQE write was seen", cmd.describe()), cmd.cqe_issued != 0);
    foreach (env.host_axi.read_log[r]) begin
      cbg_axi_burst burst = env.host_axi.read_log[r];
      bit ours = 0;
      foreach (cmd.segments[s]) begin
        if (burst.addr < ((cmd.segments[s].addr + cmd.segments[s].length + 63) & ~64'd63) &&
              (burst.addr & ~64'd63) + 64 * (burst.len + 1) > (cmd.segments[s].addr & ~64'd63))
          ours = 1;
      end
      if (!ours || burst.issued < cmd.submit_cycle) continue;
      reads_covered++;
      if (burst.done - burst.issued >= env.host_axi.slow_latency) slow_covered++;
      if (burst.done >= cmd.cqe_issued) begin
        failures++;
        $error("test: %s: CQE write at cycle %0d, list read at %h issued at %0d returned at %0d",
               cmd.describe(), cmd.cqe_issued, burst.addr, burst.issued, burst.done);
      end
    end
  end
  $display("test: %0d list reads checked against their CQE, %0d of them slow", reads_covered,
           slow_covered);
  expect_true("no list read was checked against its CQE", reads_covered > 0);
  env.host_axi.log_reads = 0;
  env.host_axi.read_log.delete();
  env.quiesce_and_check();
  sgl_read_back(1, 0, 96);
  env.quiesce_and_check();
endtask

// One change to a command's list in host memory while it is in flight
function void rewrite_list(cbg_host_cmd cmd, int unsigned mode);
  cbg_host_range segment = cmd.segments[env.rng.range(0, cmd.segments.size()-1)];
  int unsigned entries = int'(segment.length / 16);
  longint unsigned addr = segment.addr + 16 * env.rng.range(0, entries - 1);
  logic [127:0] raw = {env.mem.read_qword(addr + 8), env.mem.read_qword(addr)};
  case (mode)
    // Another block of the command with room for the same length
    0:
    if (cbg_sgl_ref::type_of(raw) == cbg_pkg::SglDataBlock && cmd.spares.size() > 0) begin
      cbg_host_range   spare = cmd.spares[env.rng.range(0, cmd.spares.size()-1)];
      longint unsigned length = cbg_sgl_ref::length_of(raw);
      if (length > spare.length) length = spare.length;
      raw = cbg_sgl_ref::make(cbg_pkg::SglDataBlock, spare.addr, length);
    end
    // A shorter Data Block
    1:
    if (cbg_sgl_ref::type_of(raw) == cbg_pkg::SglDataBlock) begin
      raw[95:64] = 4 * env.rng.range(0, int'(cbg_sgl_ref::length_of(raw) / 4));
    end
    // A segment that points back to itself
    2: raw = cbg_sgl_ref::make(cbg_pkg::SglSegment, segment.addr, segment.length);
    default: raw[127:124] = 4'h9;
  endcase
  $display("test: %s list entry at %h rewritten to %032h at cycle %0d", cmd.describe(), addr, raw,
           tb_cycle);
  env.host.write_desc(addr, raw);
endfunction

// S9: lists of namespace 2 are changed in flight while namespace 1 runs
// checked traffic. The changed commands may end with any list status and
// leave their own chunks undefined, so those chunks are written again
// before the image check.
task sgl_list_rewrite();
  int unsigned running = 2;
  longint unsigned ns1_before;
  env.host.sgl_segment_max = 4;
  env.host.sgl_data_block_percent = 0;

  // Bytes past the transfer are guard bytes, and a shortened block would
  // move the transfer onto them
  env.host.sgl_excess_percent = 0;
  env.bring_up(4);
  write_region(1, 0, 64);
  env.quiesce_and_check();
  ns1_before = done_cmds(1);
  fork
    begin
      for (int i = 0; i < 48; i++) begin
        int unsigned qid = 1 + i % 2;
        while (env.host.pending(qid) >= 8) @(negedge env.host_vif.clk);
        if (env.rng.chance(50))
          env.host.submit(as_sgl(env.make_write(qid, 1, env.rng.range(0, 60), '{unique_content()})
                          ));
        else env.host.submit(as_sgl(env.make_read(qid, 1, env.rng.range(0, 60), 3)));
      end
      running--;
    end
    begin
      for (int i = 0; i < 40; i++) begin
        automatic cbg_host_cmd cmd;
        automatic int unsigned mode = env.rng.range(0, 3);
        automatic int unsigned delay = env.rng.range(0, 400);
        int unsigned qid = 3 + i % 2;
        int unsigned chunks = env.rng.range(2, 4);
        while (env.host.pending(qid) >= 4) @(negedge env.host_vif.clk);
        if (i % 2 == 0) begin
          content_t contents[$];
          for (int c = 0; c < chunks; c++) contents.push_back(unique_content());
          cmd = env.make_write(qid, 2, 4 * (i % 16), contents);
        end else begin
          cmd = env.make_read(qid, 2, 4 * (i % 16), chunks);
        end
        void'(as_sgl(cmd));
        cmd.list_rewritten = 1;
        env.host.build_sgl(cmd, cmd.bytes, cmd.is_write());
        for (int s = 0; s < 2; s++) begin
          longint unsigned length = 4 * env.rng.range(64, 1024);
          cmd.spares.push_back(cbg_host_range::of(env.host.arena_alloc(cmd, length, 4), length));
        end
        env.host.close_arena(cmd);
        env.host.submit(cmd);
        fork
          begin
            repeat (delay) @(negedge env.host_vif.clk);
            if (!cmd.done && cmd.segments.size() > 0) rewrite_list(cmd, mode);
          end
        join_none
      end
      running--;
    end
  join_none
  wait (running == 0);
  env.wait_all_done();
  expect_true("namespace 1 made no progress beside the changed lists", done_cmds(1) > ns1_before);

  // Known content again where the changed commands wrote
  write_region(2, 0, 64, 3);
  env.quiesce_and_check();
  sgl_read_back(1, 0, 64);
  sgl_read_back(2, 0, 64, 3);
  env.quiesce_and_check();
endtask

// S10: every PSDT value with every opcode, Flush and Write Zeroes with
// DPTR left as garbage. A Dataset Management command with PSDT 01b or 10b
// deallocates its range like one over PRPs.
task sgl_psdt_opcodes();
  logic [7:0] opcodes[6] = '{
      cbg_pkg::OpcFlush,
      cbg_pkg::OpcWrite,
      cbg_pkg::OpcRead,
      cbg_pkg::OpcWriteZeroes,
      cbg_pkg::OpcDsm,
      8'h7f
  };
  cbg_host_cmd cmds[$];
  int unsigned lba = 0;
  int unsigned invalid_field = 0;
  int unsigned invalid_opcode = 0;
  env.sb.invalid_allowed = 1;
  env.bring_up(2);
  write_region(1, 0, 64);
  env.quiesce_and_check();
  foreach (opcodes[o]) begin
    for (int psdt = 0; psdt < 4; psdt++) begin
      cbg_host_cmd cmd;
      case (opcodes[o])
        cbg_pkg::OpcWrite: cmd = env.make_write(1, 1, lba, '{unique_content(), unique_content()});
        cbg_pkg::OpcRead: cmd = env.make_read(2, 1, lba, 2);
        cbg_pkg::OpcDsm:
        cmd = psdt inside {1, 2} ? make_sgl_dsm(1, 1, '{64'(lba)}, '{2}) :
            env.make_dsm(1, 1, '{64'(lba)}, '{2});
        cbg_pkg::OpcWriteZeroes: begin
          cmd = new();
          cmd.sqid = 2;
          cmd.opcode = cbg_pkg::OpcWriteZeroes;
          cmd.nsid = 1;
          cmd.slba = lba;
          cmd.nlb = 1;
          if (psdt != 3) env.sb.zeroed[cmd.serial] = '{64'(lba), 64'(lba + 1)};
        end
        cbg_pkg::OpcFlush: cmd = env.make_flush(1, 1);
        default: begin
          cmd = env.make_write(2, 1, lba, '{unique_content()});
          cmd.opcode = opcodes[o];
        end
      endcase
      cmd.psdt = psdt;
      if (opcodes[o] inside {cbg_pkg::OpcFlush, cbg_pkg::OpcWriteZeroes, 8'h7f} || psdt == 3) begin
        cmd.prp1 = env.rng.next();
        cmd.prp2 = env.rng.next();
      end
      if (opcodes[o] == cbg_pkg::OpcDsm && psdt == 3) env.sb.zeroed.delete(cmd.serial);
      if (opcodes[o] == 8'h7f) invalid_opcode++;
      else if (psdt == 3) invalid_field++;
      env.host.submit(cmd);
      cmds.push_back(cmd);
      lba += 2;
    end
  end
  env.wait_all_done();
  expect_equal("Invalid Field in Command completions", status_count(cbg_pkg::StsInvalidField),
               invalid_field);
  expect_equal("Invalid Command Opcode completions", status_count(cbg_pkg::StsInvalidOpcode),
               invalid_opcode);
  foreach (cmds[i]) begin
    if (cmds[i].opcode != 8'h7f && cmds[i].psdt != 3) begin
      expect_equal($sformatf("status of %s", cmds[i].describe()), cmds[i].status, 0);
    end
  end
  env.quiesce_and_check();
  sgl_read_back(1, 0, 64);
  env.quiesce_and_check();
endtask

// A fault on one list descriptor of a built list
function void fault_descriptor(cbg_host_cmd cmd, int unsigned kind);
  cbg_host_range segment = cmd.segments[env.rng.range(0, cmd.segments.size()-1)];
  int unsigned entries = int'(segment.length / 16);
  int unsigned index = env.rng.range(0, entries - 1);
  longint unsigned addr = segment.addr + 16 * index;
  logic [127:0] raw = {env.mem.read_qword(addr + 8), env.mem.read_qword(addr)};
  bit pointer = cbg_sgl_ref::type_of(raw) inside {cbg_pkg::SglSegment, cbg_pkg::SglLastSegment};
  case (kind)
    0: raw[127:124] = 4'h4 + 4'(env.rng.range(0, 11));
    1: raw[123:120] = 4'(env.rng.range(1, 15));
    2: if (!pointer && cmd.is_write()) raw[127:124] = cbg_pkg::SglBitBucket;
    3: if (!pointer) raw[95:64] = raw[95:64] + 2;
    4: if (!pointer) raw[63:0] = raw[63:0] + 2;
    5: if (pointer) raw[63:0] = raw[63:0] + 4;
    6: if (pointer) raw[95:64] = env.rng.chance(50) ? 0 : raw[95:64] + 8;
    7: if (index + 1 < entries) raw = cbg_sgl_ref::make(cbg_pkg::SglSegment, segment.addr, 16);
    8: if (index + 1 < entries) raw = cbg_sgl_ref::make(cbg_pkg::SglLastSegment, segment.addr, 16);
    default: raw[127:124] = 4'hf;
  endcase
  env.host.write_desc(addr, raw);
endfunction

// Every descriptor error: on SGL1 at fetch (no effect), in the list at
// task creation (the tasks before it complete) and at data time
task sgl_list_errors();
  int unsigned needed[cbg_pkg::status_t];
  cbg_pkg::status_t wanted[$] = '{
      cbg_pkg::StsSglTypeInvalid,
      cbg_pkg::StsSglGranularity,
      cbg_pkg::StsInvalidSglSegment,
      cbg_pkg::StsDataSglLength,
      cbg_pkg::StsDataTransferError
  };
  env.sb.invalid_allowed = 1;
  env.host.sgl_data_block_percent = 0;
  env.host.sgl_segment_max = 6;
  env.host.sgl_tiny_percent = 30;
  env.bring_up(3);
  write_region(1, 0, 256);
  env.quiesce_and_check();

  // SGL1 faults, checked at fetch
  for (int kind = 0; kind < 10; kind++) begin
    for (int write = 0; write < 2; write++) begin
      cbg_host_cmd cmd;
      logic [127:0] sgl1;
      int unsigned chunks = env.rng.range(1, 2);

      // A Bit Bucket SGL1 is a valid read
      if (kind == 2 && !write) continue;
      if (write) begin
        content_t contents[$];
        for (int c = 0; c < chunks; c++) contents.push_back(unique_content());
        cmd = env.make_write(1, 1, 8 * kind + 4 * write, contents);
      end else begin
        cmd = env.make_read(2, 1, 8 * kind + 4 * write, chunks);
      end
      void'(as_sgl(cmd, kind inside {2, 3, 4, 5} ? "data_block" : "random"));
      env.host.build_sgl(cmd, cmd.bytes, cmd.is_write());
      sgl1 = cmd.sgl1;
      case (kind)
        0: sgl1[127:124] = 4'h5;
        1: sgl1[123:120] = 4'h2;
        2: sgl1[127:124] = cbg_pkg::SglBitBucket;
        3: sgl1[63:0] = sgl1[63:0] + 2;
        4: sgl1[95:64] = sgl1[95:64] + 1;
        5: sgl1[95:64] = cmd.bytes - 4 * env.rng.range(1, 64);
        6: sgl1 = cbg_sgl_ref::make(cbg_pkg::SglSegment, sgl1[63:0] + 4, sgl1[95:64]);
        7: sgl1 = cbg_sgl_ref::make(cbg_pkg::SglLastSegment, sgl1[63:0], 0);
        8: sgl1 = cbg_sgl_ref::make(cbg_pkg::SglSegment, sgl1[63:0], 24);
        default: sgl1 = cbg_sgl_ref::make(cbg_pkg::SglBitBucket, 0, cmd.bytes - 4);
      endcase
      cmd.sgl1 = sgl1;
      cmd.prp1 = sgl1[63:0];
      cmd.prp2 = sgl1[127:64];
      env.host.submit(cmd);
    end
  end
  env.wait_all_done();

  // List faults anywhere in the list of 1 to 4 chunk commands
  for (int i = 0; i < 60; i++) begin
    cbg_host_cmd cmd;
    int unsigned chunks = env.rng.range(1, 4);
    int unsigned qid = 1 + i % 3;
    longint unsigned lba = 80 + 4 * (i % 40);
    while (env.host.pending(qid) >= 4) @(negedge env.host_vif.clk);
    if (i % 3 != 1) begin
      content_t contents[$];
      for (int c = 0; c < chunks; c++) contents.push_back(unique_content());
      cmd = env.make_write(qid, 1, lba, contents);
    end else begin
      cmd = env.make_read(qid, 1, lba, chunks);
    end
    void'(as_sgl(cmd));
    env.host.build_sgl(cmd, cmd.bytes, cmd.is_write());
    if (cmd.segments.size() > 0) fault_descriptor(cmd, i % 10);
    env.host.submit(cmd);

    // Commands on one LBA range run one after the other
    if (i % 40 == 39) env.wait_all_done();
  end
  env.wait_all_done();

  // Read errors on one list beat, for both walks or for the data-time walk
  // only. No descriptor lies past the transfer, so that every beat is needed.
  env.host.sgl_excess_percent = 0;
  for (int i = 0; i < 16; i++) begin
    cbg_host_cmd cmd;
    cbg_host_range segment;
    longint unsigned line;
    content_t contents[$];
    for (int c = 0; c < 3; c++) contents.push_back(unique_content());
    cmd = i % 4 == 3 ? env.make_read(2, 1, 80 + 8 * i, 3) :
        env.make_write(1, 1, 80 + 8 * i, contents);
    void'(as_sgl(cmd));
    env.host.build_sgl(cmd, cmd.bytes, cmd.is_write());
    if (cmd.segments.size() == 0) continue;
    segment = cmd.segments[env.rng.range(0, cmd.segments.size()-1)];
    line = (segment.addr + 16 * env.rng.range(0, int'(segment.length / 16) - 1)) & ~64'd63;
    if (i % 2 == 0) begin
      env.host_axi.error_low.push_back(line);
      env.host_axi.error_high.push_back(line + 63);
    end else begin
      env.host_axi.id_error_first = 88;
      env.host_axi.id_error_last  = 95;
      env.host_axi.id_error_low.push_back(line);
      env.host_axi.id_error_high.push_back(line + 63);
    end
    env.host.submit(cmd);
    env.wait_all_done();
    env.host_axi.error_low.delete();
    env.host_axi.error_high.delete();
    env.host_axi.id_error_low.delete();
    env.host_axi.id_error_high.delete();
  end

  foreach (env.sb.status_seen[status])
    $display("test: status %03h seen %0d times", status, env.sb.status_seen[status]);
  foreach (wanted[i]) begin
    expect_true($sformatf("status %03h never seen", wanted[i]), status_count(wanted[i]) > 0);
  end
  env.quiesce_and_check();
  sgl_read_back(1, 0, 256);
  env.quiesce_and_check();
endtask

task bucket_read(int unsigned qid, bit lba_4k, longint unsigned slba, int unsigned count,
                 longint unsigned lengths[$], bit buckets[$], int unsigned per_segment);
  cbg_host_cmd cmd = lba_4k ? env.make_read(qid, 1, slba, count) : sector_read(qid, 4, slba, count);
  plan(cmd, lengths, buckets, per_segment);
  env.host.submit(cmd);
endtask

// S3: Bit Buckets that cover a whole chunk task or end one, in both
// formats. No byte of a bucket may reach host memory.
task sgl_bucket_reads();
  env.cfg.ns[3].enabled = 1;
  env.cfg.ns[3].lba_4k = 0;
  env.cfg.ns[3].size_lbas = 8 * 64;
  env.bring_up(2);
  write_region(1, 0, 16);
  for (int chunk = 0; chunk < 16; chunk++) begin
    cbg_host_cmd cmd = sector_write(1, 4, 8 * chunk, 8);
    env.host.submit(cmd);
    while (!cmd.done) @(negedge env.host_vif.clk);
  end
  env.quiesce_and_check();

  for (int round = 0; round < 2; round++) begin
    int unsigned qid = 1 + round;
    bucket_read(qid, 1, 0, 1, '{4096}, '{1}, 0);
    bucket_read(qid, 1, 1, 1, '{4096}, '{1}, 4);
    bucket_read(qid, 1, 2, 3, '{4096, 4096, 4096}, '{0, 1, 0}, 2);
    bucket_read(qid, 1, 5, 2, '{3072, 1024, 4096}, '{0, 1, 0}, 3);
    bucket_read(qid, 1, 7, 2, '{4096, 4000, 96}, '{0, 1, 0}, 2);
    bucket_read(qid, 1, 9, 3, '{8192, 4096}, '{1, 0}, 2);
    bucket_read(qid, 1, 12, 3, '{4096, 4096, 4096}, '{1, 1, 1}, 3);
    bucket_read(qid, 0, 4, 12, '{2048, 4096}, '{1, 0}, 2);
    bucket_read(qid, 0, 20, 12, '{1024, 1024, 4096}, '{0, 1, 0}, 3);
    bucket_read(qid, 0, 36, 12, '{2048, 4096}, '{0, 1}, 2);
    bucket_read(qid, 0, 52, 12, '{6144}, '{1}, 0);
    bucket_read(qid, 0, 64, 16, '{4096, 4096}, '{1, 0}, 1);
    bucket_read(qid, 0, 83, 13, '{2560, 4096}, '{0, 1}, 1);
    env.wait_all_done();
  end
  expect_equal("reads checked", env.sb.reads_checked, 26);
  env.quiesce_and_check();
endtask

// Unique 4 KiB writes through SGL from 8 queues at depth 32 into one
// namespace, with SGL1 as a Data Block and then as a Last Segment of two
// Data Blocks. 4 KiB reads through SGL and through PRP at depth 4 follow.
task flood_queue_sgl(int unsigned qid, int unsigned nsid, int unsigned depth,
                     longint unsigned first_lba, longint unsigned lbas, string shape);
  longint unsigned offset = 0;
  while (!flood_stop) begin
    if (env.host.pending(qid) >= depth) begin
      @(negedge env.host_vif.clk);
      continue;
    end
    env.host.submit(as_sgl(env.make_write(qid, nsid, first_lba + offset, '{unique_content()}), shape
                    ));
    offset = (offset + 1) % lbas;
  end
endtask

task perf_unique_writes_sgl();
  string shapes[2] = '{"data_block", "last_segment_of_two"};
  longint unsigned warmup = 320;
  longint unsigned window = 384;
  longint unsigned seed = env.rng.next();
  longint unsigned latency[$];
  longint unsigned prp_p99;
  longint unsigned sgl_p99;
  void'($value$plusargs("perf_warmup=%d", warmup));
  void'($value$plusargs("perf_window=%d", window));
  set_full_rate();
  use_whole_pools();
  env.host.sgl_excess_percent = 0;
  env.bring_up(8);

  foreach (shapes[s]) begin
    longint unsigned start_cmds = done_cmds(1);
    longint unsigned start_cycle;
    longint unsigned cycles;
    real rate;
    flood_stop = 0;
    for (int q = 0; q < 8; q++) begin
      automatic int unsigned index = q;
      automatic string shape = shapes[s];
      fork
        flood_queue_sgl(1 + index, 1, 32, 256 * index, 256, shape);
      join_none
    end
    wait_done_cmds('{1}, start_cmds + warmup);
    start_cycle = tb_cycle;
    wait_done_cmds('{1}, start_cmds + warmup + window);
    cycles = tb_cycle - start_cycle;
    flood_stop = 1;
    env.wait_all_done();
    rate = real'(window) * 4096.0 / real'(cycles);
    $display(
        "perf: unique writes through SGL (%s) %0.2f bytes per cycle (%0d chunks in %0d cycles after %0d)",
        shapes[s], rate, window, cycles, warmup);
    if (rate < WriteTarget) begin
      failures++;
      $error("test: %0.2f bytes per cycle with SGL1 as %s, target at least %0.1f", rate, shapes[s],
             WriteTarget);
    end
    env.quiesce_and_check();
  end

  sgl_timed_reads(300, 256, seed, 1, latency);
  prp_p99 = percentile99(latency);
  sgl_timed_reads(300, 256, seed, 0, latency);
  sgl_p99 = percentile99(latency);
  $display("perf: 4 KiB read p99 at depth 4, %0d cycles through PRP and %0d through SGL (%0.1f%%)",
           prp_p99, sgl_p99, 100.0 * (real'(sgl_p99) - real'(prp_p99)) / real'(prp_p99));
  env.quiesce_and_check();
endtask

// One queue held at `depth` unique 32 KiB writes, each through eight 4 KiB
// Data Blocks with `per_segment` of them in a segment (0 for one Last
// Segment), walking its own LBA range
task flood_queue_32k(int unsigned qid, int unsigned nsid, int unsigned depth,
                     longint unsigned first_lba, longint unsigned lbas, int unsigned per_segment);
  longint unsigned offset = 0;
  longint unsigned lengths[$];
  bit buckets[$];
  for (int block = 0; block < 8; block++) begin
    lengths.push_back(4096);
    buckets.push_back(0);
  end
  while (!flood_stop) begin
    content_t contents[$];
    cbg_host_cmd cmd;
    if (env.host.pending(qid) >= depth) begin
      @(negedge env.host_vif.clk);
      continue;
    end
    for (int c = 0; c < 8; c++) contents.push_back(unique_content());
    cmd = as_sgl(env.make_write(qid, nsid, first_lba + offset, contents));
    plan(cmd, lengths, buckets, per_segment);
    env.host.submit(cmd);
    offset = (offset + 8) % lbas;
  end
endtask

// Unique 32 KiB writes through SGL from 8 queues at depth 32 into one
// namespace, once with SGL1 a Last Segment of eight Data Blocks and once a
// chain of four segments of two. Each queue has 1,024 LBAs of its own, so no
// two writes in flight meet on a chunk. The window counts bytes of whole
// commands, from the completion that ends the warm-up to the one that ends
// the window.
task perf_unique_writes_sgl_32k();
  string shapes[2] = '{"Last Segment of eight Data Blocks", "four segments of two Data Blocks"};
  int unsigned per_segment[2] = '{0, 2};
  longint unsigned warmup = 320;
  longint unsigned window = 384;
  void'($value$plusargs("perf_warmup=%d", warmup));
  void'($value$plusargs("perf_window=%d", window));
  set_full_rate();
  env.cfg.ns[0].size_lbas = 8192;
  use_whole_pools();
  env.host.sgl_excess_percent = 0;
  env.bring_up(8);

  foreach (shapes[s]) begin
    longint unsigned start_bytes = done_bytes(1);
    longint unsigned window_bytes;
    longint unsigned start_cycle;
    longint unsigned cycles;
    real rate;
    flood_stop = 0;
    for (int q = 0; q < 8; q++) begin
      automatic int unsigned index = q;
      automatic int unsigned count = per_segment[s];
      fork
        flood_queue_32k(1 + index, 1, 32, 1024 * index, 1024, count);
      join_none
    end
    wait_done_bytes(1, start_bytes + 4096 * warmup);
    start_cycle  = tb_cycle;
    window_bytes = done_bytes(1);
    wait_done_bytes(1, start_bytes + 4096 * (warmup + window));
    cycles = tb_cycle - start_cycle;
    window_bytes = done_bytes(1) - window_bytes;
    flood_stop = 1;
    env.wait_all_done();
    rate = real'(window_bytes) / real'(cycles);
    $display(
        "perf: unique 32 KiB writes through SGL (%s) %0.2f bytes per cycle (%0d chunks in %0d cycles after %0d)",
        shapes[s], rate, window_bytes / 4096, cycles, warmup);
    if (rate < WriteTarget) begin
      failures++;
      $error("test: %0.2f bytes per cycle with %s, target at least %0.1f", rate, shapes[s],
             WriteTarget);
    end
    env.quiesce_and_check();
  end
endtask

task wait_done_bytes(int unsigned nsid, longint unsigned bytes);
  while (done_bytes(nsid) < bytes) @(negedge env.host_vif.clk);
endtask
