// Top-level tests, picked by +test=NAME

class cbg_top_tests;
  cbg_top_env  env;
  int unsigned failures;

  function new(cbg_top_env env);
    this.env = env;
  endfunction

  function void expect_equal(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected) begin
      failures++;
      $error("test: %s is %0d, expected %0d", what, seen, expected);
    end
  endfunction

  function int unsigned used_blocks();
    int unsigned used = 0;
    for (longint unsigned block = 0; block < env.cfg.blk_count; block++) begin
      logic [127:0] entry = env.block_entry(block);
      if (entry[31:0] != 0) used++;
    end
    return used;
  endfunction

  function content_t unique_content();
    return content_of(1000 + env.fresh_value());
  endfunction

  task read_back(int unsigned nsid, longint unsigned first, longint unsigned count,
                 int unsigned sqid = 1);
    for (longint unsigned lba = first; lba < first + count; lba += 4) begin
      env.read_chunks(sqid, nsid, lba, (first + count - lba) < 4 ? int'(first + count - lba) : 4);
    end
  endtask

  // Each test returns with every command complete and a final image check
  task run(string name);
    case (name)
      "unique_writes": unique_writes();
      "dup_hashed_at_once": dup_hashed_at_once();
      "read_after_write": read_after_write();
      "overwrite_frees": overwrite_frees();
      "rewrite_same": rewrite_same();
      "queues_depth32": queues_depth32();
      "random_mixed": random_mixed();
      "reset_mid_traffic": reset_mid_traffic();
      "planned_reset": planned_reset();
      "first_cycle_access": first_cycle_access();
      "delete_sq_in_flight": delete_sq_in_flight();
      "cc_disable_in_flight": cc_disable_in_flight();
      "media_errors": media_errors();
      "host_data_error": host_data_error();
      "write_fua": write_fua();
      "flush_durable": flush_durable();
      "write_zeroes": write_zeroes();
      "dsm_deallocate": dsm_deallocate();
      "lba512_partial": lba512_partial();
      "verify_duplicates": verify_duplicates(0);
      "verify_corrupt": verify_duplicates(1);
      "dedup_off": dedup_off();
      "perf_unique_writes": perf_unique_writes();
      "perf_fairness": perf_fairness(0);
      "perf_fairness_domains": perf_fairness(1);
      "perf_read_isolation": perf_read_isolation();
      "perf_read_isolation_in_order": perf_read_isolation_in_order();
      "aw_hold_host": aw_hold_host();
      "aw_hold_dram": aw_hold_dram();
      default: begin
        bit found;
        run_error_test(name, found);
        if (!found) run_qos_test(name, found);
        if (!found) run_ct_test(name, found);
        if (!found) run_sgl_test(name, found);
        if (!found) run_port_test(name, found);
        if (!found) $fatal(1, "test: unknown test %s", name);
      end
    endcase
  endtask

  // Unique 1 to 4 chunk writes to distinct LBAs, read back
  task unique_writes();
    longint unsigned lba = 0;
    env.bring_up(1);
    for (int i = 0; i < 48; i++) begin
      content_t contents[$];
      int unsigned chunks = env.rng.range(1, 4);
      for (int c = 0; c < chunks; c++) contents.push_back(unique_content());
      env.write_chunks(1, 1, lba, contents);
      lba += chunks;
    end
    env.quiesce_and_check();
    expect_equal("used blocks", used_blocks(), lba);
    read_back(1, 0, lba);
    env.quiesce_and_check();
  endtask

  // The same content to 16 LBAs on four queues, so the hashes overlap
  task dup_hashed_at_once();
    content_t same = unique_content();
    int unsigned running = 16;
    env.bring_up(4);
    for (int i = 0; i < 16; i++) begin
      automatic int unsigned index = i;
      fork
        begin
          env.write_chunks(1 + index % 4, 1, 100 + index, '{same});
          running--;
        end
      join_none
    end
    wait (running == 0);
    env.quiesce_and_check();
    expect_equal("used blocks", used_blocks(), 1);
    read_back(1, 100, 16);
    env.quiesce_and_check();
  endtask

  // Reads issued right behind writes to the same chunks, and after them
  task read_after_write();
    env.bring_up(2);
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 8; i++) begin
        env.write_chunks(1, 1, 8 * i, '{unique_content(), unique_content()});
        env.read_chunks(2, 1, 8 * i, 2);
      end
      env.wait_all_done();
      read_back(1, 0, 64);
    end
    env.quiesce_and_check();
  endtask

  // An overwrite frees the old block: index entry gone, block back in the ring
  task overwrite_frees();
    content_t first = unique_content();
    logic [63:0] old_entry;
    logic [63:0] new_entry;
    logic [127:0] old_block;
    env.bring_up(1);
    env.write_chunks(1, 1, 7, '{first});
    env.quiesce_and_check();
    old_entry = env.l2p(1, 7);
    expect_equal("used blocks after the first write", used_blocks(), 1);
    env.write_chunks(1, 1, 7, '{unique_content()});
    env.quiesce_and_check();
    new_entry = env.l2p(1, 7);
    old_block = env.block_entry(old_entry[39:0]);
    expect_equal("count of the overwritten block", old_block[31:0], 0);
    expect_equal("used blocks after the overwrite", used_blocks(), 1);
    if (new_entry[39:0] == old_entry[39:0]) begin
      failures++;
      $error("test: overwrite kept block %0d", old_entry[39:0]);
    end

    // The old content written again must not find a stale index entry
    env.write_chunks(1, 1, 9, '{first});
    env.quiesce_and_check();
    read_back(1, 7, 3);
    env.quiesce_and_check();
  endtask

  // A chunk rewritten with its own content keeps its block at count 1
  task rewrite_same();
    content_t same = unique_content();
    logic [63:0] original;
    logic [63:0] rewritten;
    logic [127:0] block;
    env.bring_up(1);
    env.write_chunks(1, 1, 3, '{same});
    env.quiesce_and_check();
    original = env.l2p(1, 3);
    for (int i = 0; i < 4; i++) env.write_chunks(1, 1, 3, '{same});
    env.quiesce_and_check();
    rewritten = env.l2p(1, 3);
    block = env.block_entry(rewritten[39:0]);
    expect_equal("block after the rewrite", rewritten[39:0], original[39:0]);
    expect_equal("count after the rewrite", block[31:0], 1);
    expect_equal("used blocks", used_blocks(), 1);
    read_back(1, 3, 1);
    env.quiesce_and_check();
  endtask

  // Eight queues held at depth 32
  task queues_depth32();
    env.bring_up(8);
    env.random_traffic(96, 32, 70, 0, 20, 512, 2);
    env.quiesce_and_check();
  endtask

  // Mixed traffic with DRAM reordering and back-pressure everywhere
  task random_mixed();
    env.dram.jitter = 40;
    env.dram.ar_ready_percent = 70;
    env.dram.aw_ready_percent = 70;
    env.dram.w_ready_percent = 70;
    env.host_axi.ar_ready_percent = 60;
    env.host_axi.w_ready_percent = 60;
    env.host_axi.b_ready_percent = 70;
    env.flash.cmd_ready_percent = 60;
    env.flash.cpl_hold_percent = 20;
    env.host.doorbell_batch_percent = 30;
    env.bring_up(4);
    for (int round = 0; round < 3; round++) begin
      env.random_traffic(48, 16, 60, 3, 30, 128, 4);
      env.quiesce_and_check();
    end
  endtask

  // Unplanned reset under traffic, then a fresh start
  task reset_mid_traffic();
    bit traffic_done = 0;
    env.bring_up(4);
    fork
      begin
        env.random_traffic(64, 16, 70, 0, 30, 256, 3);
        traffic_done = 1;
      end
    join_none
    repeat (env.rng.range(20_000, 40_000)) @(negedge env.host_vif.clk);
    env.pulse_reset(env.rng.range(1, 20));
    wait (traffic_done);
    env.store.abandon_in_flight();
    env.sb.open_cmds.delete();
    env.sb.open_writes.delete();
    env.bring_up(4);
    env.random_traffic(32, 16, 70, 0, 30, 256, 3);
    env.quiesce_and_check();
    read_back(1, 0, 256);
    env.quiesce_and_check();
  endtask

  // Planned reset after stop, idle and clean; the data reads back
  task planned_reset();
    longint unsigned head;
    longint unsigned tail;
    env.bring_up(2);
    env.random_traffic(64, 16, 90, 0, 30, 256, 3, 3);
    env.quiesce_and_check();
    head = env.cfg.ring_head;
    tail = env.cfg.ring_tail;
    env.fw.set_fetch(0, 1);
    env.pulse_reset(4);
    env.cfg.ring_head = head;
    env.cfg.ring_tail = tail;
    env.bring_up(2, 0);
    for (int nsid = 1; nsid <= 3; nsid++) read_back(nsid, 0, 256, 1 + nsid % 2);
    env.quiesce_and_check();
  endtask

  // Register accesses in the first cycle after reset, then ordinary traffic
  task first_cycle_access();
    logic [31:0] value;
    logic [31:0] bar_value;
    logic [31:0] mgmt_value;
    env.first_cycle_accesses(bar_value, mgmt_value);
    expect_equal("BAR0 ASQ low written in the first cycle", bar_value, 32'h1234_5000);
    expect_equal("event enable written in the first cycle", mgmt_value, 32'h0000_01ff);
    env.bring_up(1);
    env.bar.read(cbg_regs_pkg::BarAsqLo, value);
    expect_equal("ASQ low after bring-up", value, env.host.sqs[0].base[31:0]);
    env.random_traffic(16, 8, 70, 0, 20, 64, 2, 1);
    env.quiesce_and_check();
  endtask

  // Delete I/O SQ with commands in flight: its CQE comes after every
  // fetched command's CQE, and commands never fetched leave no trace
  task delete_sq_in_flight();
    logic [31:0] dw0;
    env.bring_up(2);
    for (int i = 0; i < 40; i++) begin
      env.host.doorbell_batch_percent = 0;
      env.write_chunks(1, 1, 2 * i, '{unique_content(), unique_content()});
    end
    env.admin(8'h00, 32'd1, 32'd0, 0, dw0);
    env.host.abandon(1);
    repeat (4096) @(negedge env.host_vif.clk);
    env.quiesce_and_check();
    read_back(1, 0, 80, 2);
    env.quiesce_and_check();
  endtask

  // CC.EN cleared under traffic: firmware drains, clears CSTS.RDY, and the
  // controller comes back with the data intact
  task cc_disable_in_flight();
    logic [31:0] csts;
    int unsigned polls = 0;
    bit traffic_done = 0;
    env.bring_up(2);
    fork
      begin
        env.random_traffic(40, 16, 80, 0, 30, 128, 3);
        traffic_done = 1;
      end
    join_none
    repeat (env.rng.range(5_000, 15_000)) @(negedge env.host_vif.clk);
    env.bar.write(cbg_regs_pkg::BarCc, 32'h0046_0000);
    do begin
      repeat (64) @(negedge env.host_vif.clk);
      env.bar.read(cbg_regs_pkg::BarCsts, csts);
      if (++polls > 4000) $fatal(1, "test: CSTS.RDY still set after CC.EN = 0");
    end while (csts[0]);
    repeat (4096) @(negedge env.host_vif.clk);
    for (int qid = 1; qid <= 2; qid++) env.host.abandon(qid);
    env.host.abandon(0);
    tb_epoch++;
    wait (traffic_done);
    env.host.reset();
    env.bring_up(2, 0, 1, 0);
    read_back(1, 0, 128);
    env.quiesce_and_check();
  endtask

  // SLVERR on one data page of some writes and reads: Data Transfer Error for
  // exactly those commands, and the other chunks of a failed write may land
  task host_data_error();
    env.bring_up(2);
    for (int i = 0; i < 24; i++) begin
      cbg_host_cmd cmd;
      if (i % 2 == 0)
        cmd = env.make_write(
            1 + i % 2, 1, 4 * i, '{unique_content(), unique_content(), unique_content()}
        );
      else cmd = env.make_read(1 + i % 2, 1, 4 * (i - 1), 3);
      env.host.build_prps(cmd);
      if (i % 3 == 0) begin
        longint unsigned page = cmd.pages[env.rng.range(0, cmd.pages.size()-1)];
        env.host_axi.error_low.push_back(page);
        env.host_axi.error_high.push_back(page + 4095);
      end
      env.host.submit(cmd);
      env.wait_all_done();
    end
    env.host_axi.error_low.delete();
    env.host_axi.error_high.delete();
    env.quiesce_and_check();
    read_back(1, 0, 96);
    env.quiesce_and_check();
  endtask

  // Media errors on one try in eight; three in a row reach the host. Then one
  // write and one read alone for each run of 1, 2 and 3 failed attempts, so
  // that each run is met whatever the random traffic drew: a run of 1 or 2 is
  // recovered by the retries, a run of 3 ends the command with its status.
  task media_errors();
    int unsigned weights[3] = env.flash.attempts_weight;
    env.flash.media_error_percent = 12;
    env.image.expect_indexed = 1;
    env.bring_up(2);
    env.random_traffic(64, 8, 60, 0, 20, 128, 2);
    env.quiesce_and_check();
    env.sb.check_faults_claimed();
    env.flash.media_error_percent = 0;
    for (int run = 1; run <= 3; run++) begin
      media_run(cbg_pkg::FlashWrite, run, 1024 + 8 * run);
      media_run(cbg_pkg::FlashRead, run, 1536 + 8 * run);
    end
    env.flash.attempts_weight = weights;
    env.quiesce_and_check();
    env.sb.check_faults_claimed();
  endtask

  // One command whose every flash access fails `run` times in a row: the
  // model's record must show attempts 1 to `run` of that operation, and the
  // command ends with success, or with its media status after three
  task media_run(cbg_pkg::flash_op_e op, int unsigned run, longint unsigned slba);
    cbg_host_cmd cmd;
    int unsigned faults_before;
    int unsigned deepest = 0;
    content_t contents[$] = '{unique_content()};
    if (op == cbg_pkg::FlashRead) begin
      env.write_chunks(1, 1, slba, contents);
      env.quiesce_and_check();
    end
    faults_before = env.flash.faults.size();
    env.flash.attempts_weight = '{run == 1 ? 100 : 0, run == 2 ? 100 : 0, run == 3 ? 100 : 0};
    env.flash.media_error_percent = 100;
    cmd = (op == cbg_pkg::FlashWrite) ? env.make_write(1, 1, slba, contents) :
        env.make_read(1, 1, slba, 1);
    env.host.submit(cmd);
    env.wait_all_done();
    env.flash.media_error_percent = 0;
    for (int i = faults_before; i < env.flash.faults.size(); i++) begin
      if (env.flash.faults[i].op == op && !env.flash.faults[i].corrupt &&
          env.flash.faults[i].attempt > deepest)
        deepest = env.flash.faults[i].attempt;
    end
    expect_equal($sformatf("deepest failed attempt of op %0d with runs of %0d", op, run), deepest,
                 run);
    expect_equal($sformatf("status of op %0d after a run of %0d", op, run), cmd.status,
                 run < 3 ? cbg_pkg::StsSuccess :
                 op == cbg_pkg::FlashWrite ? cbg_pkg::StsWriteFault :
                 cbg_pkg::StsUnrecoveredRead);
  endtask

  // A FUA write's L2P entry is in DRAM at its completion, without a clean
  task write_fua();
    content_t contents[$];
    env.sb.check_durability = 1;
    env.bring_up(1);
    for (int i = 0; i < 16; i++) begin
      cbg_host_cmd cmd;
      contents.push_back(unique_content());
      cmd = env.make_write(1, 1, i, '{contents[i]});
      cmd.fua = 1;
      env.host.submit(cmd);
    end
    env.wait_all_done();
    check_durable(1, 0, contents);
    expect_equal("FUA writes checked at their completion", env.sb.fua_completed, 16);
    env.quiesce_and_check();
    read_back(1, 0, 16);
    env.quiesce_and_check();
  endtask

  // Writes completed before a Flush have their L2P entries in DRAM when the
  // Flush completes
  task flush_durable();
    content_t contents[$];
    env.sb.check_durability = 1;
    env.bring_up(1);
    for (int i = 0; i < 16; i++) contents.push_back(unique_content());
    for (int i = 0; i < 16; i += 4) env.write_chunks(1, 1, 32 + i, contents[i:i+3]);
    env.wait_all_done();
    env.host.submit(env.make_flush(1, 1));
    env.wait_all_done();
    check_durable(1, 32, contents);
    expect_equal("writes checked at the Flush completion", env.sb.durable_writes.size(), 16);
    env.quiesce_and_check();
  endtask

  function void check_durable(int unsigned nsid, longint unsigned first, content_t contents[$]);
    foreach (contents[i]) begin
      logic [63:0] entry = env.l2p(nsid, first + i);
      if (entry[41:40] != 2'd2 || !env.image.block_holds(entry[39:0], contents[i])) begin
        failures++;
        $error("test: ns %0d chunk %0d L2P %h in DRAM at completion does not name its data", nsid,
               first + i, entry);
      end
    end
  endfunction

  // Write Zeroes over written chunks; the blocks are freed
  task write_zeroes();
    env.bring_up(1);
    env.write_chunks(1, 1, 0,
                     '{unique_content(), unique_content(), unique_content(), unique_content()});
    env.quiesce_and_check();
    begin
      cbg_host_cmd cmd = new();
      cbg_ref_write records[$];
      cmd.sqid = 1;
      cmd.opcode = cbg_pkg::OpcWriteZeroes;
      cmd.nsid = 1;
      cmd.slba = 1;
      cmd.nlb = 1;
      env.host.submit(cmd);
      for (int c = 1; c <= 2; c++)
      records.push_back(env.store.write_submitted(0, c, '0, cmd.serial));
      env.wait_all_done();
      foreach (records[i]) env.store.write_completed(records[i], cmd.status != 0);
    end
    env.quiesce_and_check();
    expect_equal("used blocks", used_blocks(), 2);
    read_back(1, 0, 4);
    env.quiesce_and_check();
  endtask

  // Deallocate of a range of whole chunks
  task dsm_deallocate();
    cbg_host_cmd cmd;
    cbg_ref_write records[$];
    longint unsigned range_page;
    env.bring_up(1);
    env.write_chunks(1, 1, 0,
                     '{unique_content(), unique_content(), unique_content(), unique_content()});
    env.quiesce_and_check();
    range_page = env.mem.alloc_page();
    env.mem.write_dword(range_page + 0, 0);
    env.mem.write_dword(range_page + 4, 2);
    env.mem.write_qword(range_page + 8, 1);
    cmd = new();
    cmd.sqid = 1;
    cmd.opcode = cbg_pkg::OpcDsm;
    cmd.nsid = 1;
    cmd.prp1 = range_page;
    cmd.admin = 0;
    cmd.cdw10 = 0;
    cmd.cdw11 = 32'h4;
    env.host.submit(cmd);
    for (int c = 1; c <= 2; c++) records.push_back(env.store.write_submitted(0, c, '0, cmd.serial));
    env.wait_all_done();
    foreach (records[i]) env.store.write_completed(records[i], cmd.status != 0);
    env.quiesce_and_check();
    expect_equal("used blocks", used_blocks(), 2);
    read_back(1, 0, 4);
    env.quiesce_and_check();
  endtask

  // 512-byte format: sector writes into chunks, one command per chunk at a time
  task lba512_partial();
    env.cfg.ns[3].enabled = 1;
    env.cfg.ns[3].lba_4k = 0;
    env.cfg.ns[3].size_lbas = 8 * 64;
    env.bring_up(1);
    for (int i = 0; i < 32; i++) begin
      longint unsigned chunk = env.rng.range(0, 15);
      int unsigned first = env.rng.range(0, 7);
      int unsigned count = env.rng.range(1, 8 - first);
      content_t options[$];
      content_t merged;
      cbg_host_cmd cmd;
      env.wait_all_done();
      env.store.candidates(3, chunk, tb_cycle, tb_cycle, options);
      merged = options[0];
      for (int s = first; s < first + count; s++)
      merged[s*32+:32] = {env.fresh_value(), 3'(s)} + 32'h1000_0000;
      cmd = new();
      cmd.sqid = 1;
      cmd.opcode = cbg_pkg::OpcWrite;
      cmd.nsid = 4;
      cmd.slba = chunk * 8 + first;
      cmd.nlb = count - 1;
      cmd.lba_bytes = 512;
      cmd.bytes = 512 * count;
      cmd.content.push_back(merged);
      env.host.submit(cmd);
    end
    env.quiesce_and_check();
  endtask

  // Many identical chunks in verify mode, with and without corrupted reads
  task verify_duplicates(bit corrupt);
    content_t same = unique_content();
    env.cfg.ns[0].verify = 1;
    if (corrupt) begin
      env.flash.corrupt_percent = 50;
      env.image.expect_indexed  = 0;
    end
    env.bring_up(4);
    for (int i = 0; i < 64; i++) env.write_chunks(1 + i % 4, 1, i, '{same});
    env.quiesce_and_check();
    if (!corrupt) expect_equal("used blocks", used_blocks(), 1);
    env.flash.corrupt_percent = 0;
    read_back(1, 0, 64);
    env.quiesce_and_check();
  endtask

  // Dedup off: every chunk takes a block of its own, not indexed
  task dedup_off();
    content_t same = unique_content();
    env.cfg.ns[0].dedup = 0;
    env.image.expect_indexed = 0;
    env.bring_up(1);
    for (int i = 0; i < 8; i++) env.write_chunks(1, 1, i, '{same});
    env.quiesce_and_check();
    expect_equal("used blocks", used_blocks(), 8);
    read_back(1, 0, 8);
    env.quiesce_and_check();
  endtask

  `include "cbg_top_perf.svh"
  `include "cbg_top_error_tests.svh"
  `include "cbg_top_qos_tests.svh"
  `include "cbg_top_ct_tests.svh"
  `include "cbg_top_sgl_tests.svh"
  `include "cbg_top_slave_tests.svh"
  `include "cbg_top_port_tests.svh"
endclass
