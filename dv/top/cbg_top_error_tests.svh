// Error-path, corner-case and durability tests, included in the body of
// cbg_top_tests

  // Returns 0 for a name that is not one of these tests
  task automatic run_error_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "dram_errors": dram_errors();
      "host_fetch_errors": host_fetch_errors();
      "prp_list_error": prp_list_error();
      "cqe_write_error": cqe_write_error();
      "saturated_count": saturated_count();
      "dealloc_race": dealloc_race();
      "index_full": index_full();
      "partial_merge_race": partial_merge_race();
      "hot_chunk_reads": hot_chunk_reads();
      "aer_cc_disable": aer_cc_disable();
      "admin_pool_full": admin_pool_full();
      "command_checks": command_checks();
      "fua_flush_random": fua_flush_random();
      "reset_after_fua": reset_after_fua();
      "flush_throughput": flush_throughput();
      default: found = 1'b0;
    endcase
  endtask

  // Helpers
  function void expect_true(string what, bit condition);
    if (!condition) begin
      failures++;
      $error("test: %s", what);
    end
  endfunction

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge env.host_vif.clk);
  endtask

  task read_csts(output logic [31:0] csts);
    env.bar.read(cbg_regs_pkg::BarCsts, csts);
  endtask

  task sq_count(int unsigned qid, output logic [31:0] count);
    env.fw.write(cbg_regs_pkg::CsrSqCountQid, qid);
    env.fw.read(cbg_regs_pkg::CsrSqCount, count);
  endtask

  function int unsigned event_count(int unsigned event_bit);
    return env.fw.events_seen.exists(event_bit) ? env.fw.events_seen[event_bit] : 0;
  endfunction

  // A command whose CQE the block lost: its chunks may or may not have
  // landed, and the host stops waiting for it
  function void lose_command(cbg_host_cmd cmd);
    if (env.sb.open_writes.exists(cmd.serial)) begin
      foreach (env.sb.open_writes[cmd.serial][i]) begin
        env.store.write_completed(env.sb.open_writes[cmd.serial][i], 1);
      end
    end
    env.sb.open_writes.delete(cmd.serial);
    env.sb.open_cmds.delete(cmd.serial);
    if (env.host.outstanding.exists(cmd.sqid)) begin
      cbg_host_cmd open[int unsigned] = env.host.outstanding[cmd.sqid];
      open.delete(cmd.cid);
      env.host.outstanding[cmd.sqid] = open;
    end
    if (cmd.moves_data()) env.host.release_pages(cmd);
  endfunction

  function int unsigned index_entries();
    longint unsigned buckets = longint'(1) << env.cfg.index_log2_buckets;
    int unsigned entries = 0;
    for (longint unsigned slot = 0; slot < buckets * 4 + env.cfg.overflow_entries; slot++) begin
      longint unsigned addr = slot >= buckets * 4 ?
          env.cfg.overflow_base() + 64 * (slot - buckets * 4) : env.cfg.index_base + 64 * slot;
      cbg_pkg::line_t line = env.dram.peek_line(addr);
      if (line[300]) entries++;
    end
    return entries;
  endfunction

  // Block named by the index entry of a digest, or all ones when none
  function longint unsigned indexed_block(int unsigned domain, logic [255:0] digest);
    longint unsigned buckets = longint'(1) << env.cfg.index_log2_buckets;
    longint unsigned found = '1;
    for (longint unsigned slot = 0; slot < buckets * 4 + env.cfg.overflow_entries; slot++) begin
      longint unsigned addr = slot >= buckets * 4 ?
          env.cfg.overflow_base() + 64 * (slot - buckets * 4) : env.cfg.index_base + 64 * slot;
      cbg_pkg::line_t line = env.dram.peek_line(addr);
      if (line[300] && line[299:296] == domain && line[255:0] == digest) found = line[295:256];
    end
    return found;
  endfunction

  task submit_after(cbg_host_cmd cmd, int unsigned delay, ref int unsigned running);
    wait_cycles(delay);
    env.host.submit(cmd);
    running--;
  endtask

  // DRAM SLVERR and DECERR on random line reads and writes under mixed
  // traffic. Only commands in flight at an error may end with Internal Error.
  task dram_errors();
    int unsigned needed = 0;
    env.dram.jitter = 40;
    env.dram.ar_ready_percent = 70;
    env.dram.aw_ready_percent = 70;
    env.dram.w_ready_percent = 70;
    env.flash.cmd_ready_percent = 70;
    env.host.doorbell_batch_percent = 20;
    env.bring_up(4);
    env.random_traffic(16, 8, 70, 0, 30, 128, 3);
    env.wait_all_done();

    env.dram.read_error_percent = 1;
    env.dram.write_error_percent = 3;
    env.dram.error_limit = 16;
    env.dram.error_spacing = 1500;
    env.random_traffic(48, 16, 60, 2, 30, 128, 3);
    env.wait_all_done();
    env.dram.read_error_percent = 0;
    env.dram.write_error_percent = 0;
    $display("test: %0d DRAM errors injected, %0d write lines lost, %0d Internal Errors",
             env.dram.errors_injected, env.dram.write_error_lines.size(),
             env.sb.status_seen.exists(
             cbg_pkg::StsInternalError
             ) ? env.sb.status_seen[cbg_pkg::StsInternalError] : 0);
    expect_true("no DRAM error was injected", env.dram.errors_injected > 0);

    // Index, block table and L2P lines are read only on a task's miss, so
    // a failed read there must fail that task
    foreach (env.dram.read_error_addrs[i]) begin
      longint unsigned addr = env.dram.read_error_addrs[i];
      bit task_line = addr < env.cfg.overflow_base() + 64 * env.cfg.overflow_entries ||
          addr >= env.cfg.ns[0].l2p_base || (addr >= env.cfg.blk_table_base &&
          addr < env.cfg.blk_table_base + 16 * env.cfg.blk_count);
      $display("test: DRAM read error at %h, %s", addr, task_line ? "a task's line" : "ring");
      if (task_line) needed++;
    end
    if (needed > 0) begin
      expect_true("a failed metadata read failed no command",
                  env.sb.status_seen.exists(cbg_pkg::StsInternalError));
    end

    // Every chunk reads back as one of its contents before the check
    for (int nsid = 1; nsid <= 3; nsid++) read_back(nsid, 0, 128, 1 + nsid);
    env.wait_all_done();
    expect_true("dram_error event not raised", event_count(cbg_regs_pkg::EvtDramError) > 0);
    expect_true("CSTS.CFS clear at a dram_error event", env.fw.cfs_missing == 0);
    env.image.after_dram_error = 1;
    env.image.expect_indexed = 0;
    env.quiesce_and_check();
  endtask

  // SLVERR on the SQE fetches of one SQ: its SQEs stay, no SQ is fetched
  // while CSTS.CFS is set, and the SQEs run once firmware clears it
  task host_fetch_errors();
    cbg_host_cmd held[$];
    cbg_host_cmd late;
    logic [31:0] csts;
    int unsigned waited = 0;
    env.fw.clear_cfs = 0;
    env.bring_up(2);
    for (int i = 0; i < 4; i++) begin
      env.write_chunks(1, 1, 4 * i, '{unique_content(), unique_content()});
    end
    env.wait_all_done();

    for (int i = 0; i < 6; i++) begin
      env.write_chunks(1, 1, 32 + 4 * i, '{unique_content(), unique_content()});
    end
    env.host_axi.error_low.push_back(env.host.sqs[2].base);
    env.host_axi.error_high.push_back(env.host.sqs[2].base + 4095);
    for (int i = 0; i < 3; i++) begin
      cbg_host_cmd cmd = env.make_write(2, 1, 100 + i, '{unique_content()});
      env.host.submit(cmd);
      held.push_back(cmd);
    end
    while (event_count(cbg_regs_pkg::EvtFetchError) == 0 && waited < 40_000) begin
      wait_cycles(64);
      waited += 64;
    end
    expect_true("fetch_error event not raised", event_count(cbg_regs_pkg::EvtFetchError) > 0);
    expect_true("CSTS.CFS clear at the fetch_error event", env.fw.cfs_missing == 0);
    read_csts(csts);
    expect_true("BAR0 CSTS.CFS clear after a fetch error", csts[1] === 1'b1);

    // Nothing is fetched while CFS is set
    late = env.make_write(1, 1, 200, '{unique_content()});
    env.host.submit(late);
    wait_cycles(8000);
    expect_true("a command was fetched while CSTS.CFS was set", !late.done);
    foreach (held[i]) begin
      expect_true($sformatf("SQE %0d of the failed fetch completed", i), !held[i].done);
    end

    env.host_axi.error_low.delete();
    env.host_axi.error_high.delete();
    env.fw.clear_fatal_status();
    env.fw.clear_cfs = 1;
    env.wait_all_done();
    foreach (held[i]) begin
      expect_true($sformatf("SQE %0d of the failed fetch never ran", i), held[i].done);
    end
    env.quiesce_and_check();
    read_back(1, 0, 204);
    env.quiesce_and_check();
  endtask

  // SLVERR on PRP list pages, chained ones included: Data Transfer Error for
  // exactly those commands
  task prp_list_error();
    env.host.short_list_percent = 50;
    env.bring_up(2);
    for (int i = 0; i < 24; i++) begin
      cbg_host_cmd cmd;
      if (i % 2 == 0)
        cmd = env.make_write(
            1, 1, 8 * i, '{unique_content(), unique_content(), unique_content(), unique_content()}
        );
      else cmd = env.make_read(2, 1, 8 * (i - 1), 4);
      env.host.build_prps(cmd);
      if (i % 3 != 2 && cmd.list_pages.size() > 0) begin
        longint unsigned page = cmd.list_pages[env.rng.range(0, cmd.list_pages.size()-1)];
        env.host_axi.error_low.push_back(page);
        env.host_axi.error_high.push_back(page + 4095);
      end
      env.host.submit(cmd);
      if (i % 2 == 1) env.wait_all_done();
    end
    env.wait_all_done();
    expect_true("no PRP list error was injected", env.host_axi.errors_injected > 0);
    env.host_axi.error_low.delete();
    env.host_axi.error_high.delete();
    env.quiesce_and_check();
    read_back(1, 0, 192);
    env.quiesce_and_check();
  endtask

  // SLVERR on a CQE write: the CQE is lost without an MSI-X request, the slot
  // is freed, CSTS.CFS and cqe_error are set, and other commands finish
  task cqe_write_error();
    cbg_host_cmd lost;
    logic [31:0] count;
    int unsigned waited = 0;
    int unsigned vector;
    env.bring_up(2);
    vector = env.host.cqs[2].vector;
    for (int i = 0; i < 8; i++) begin
      env.write_chunks(1, 1, 4 * i, '{unique_content(), unique_content()});
    end
    env.host_axi.error_low.push_back(env.host.cqs[2].base);
    env.host_axi.error_high.push_back(env.host.cqs[2].base + 4095);
    lost = env.make_write(2, 1, 300, '{unique_content()});
    env.host.submit(lost);
    while (event_count(cbg_regs_pkg::EvtCqeError) == 0 && waited < 40_000) begin
      wait_cycles(64);
      waited += 64;
    end
    expect_true("cqe_error event not raised", event_count(cbg_regs_pkg::EvtCqeError) > 0);
    expect_true("CSTS.CFS clear at the cqe_error event", env.fw.cfs_missing == 0);
    wait_cycles(2000);
    expect_true("the lost CQE reached the host", !lost.done);
    expect_true($sformatf("MSI-X requested on vector %0d for a lost CQE", vector),
                !env.host.interrupts.exists(vector) || env.host.interrupts[vector] == 0);
    sq_count(2, count);
    expect_equal("slots held by SQ 2 after the lost CQE", count, 0);
    lose_command(lost);
    env.host_axi.error_low.delete();
    env.host_axi.error_high.delete();
    env.host.sqs[2].enabled = 0;
    env.wait_all_done();
    env.quiesce_and_check();
    read_back(1, 0, 32);
    env.quiesce_and_check();
  endtask

  // A preloaded count one below saturation: the next duplicate saturates
  // it, the one after gets a new block that takes over the index entry
  task saturated_count();
    content_t same = unique_content();
    longint unsigned buckets;
    longint unsigned saturated;
    longint unsigned bucket;
    logic [255:0] digest;
    cbg_pkg::line_t entry;
    logic [127:0] block;
    logic [63:0] mapped;
    longint unsigned fresh;
    cbg_host_cmd cmd;

    // Block X at the ring head holds the content, indexed, mapped by chunk 0
    env.fw.make_salts();
    env.fw.format_dram();
    env.store.clear();
    buckets = longint'(1) << env.cfg.index_log2_buckets;
    saturated = env.dram.peek_qword(env.cfg.ring_base + 8 * env.cfg.ring_head) & 40'hff_ffff_ffff;
    env.cfg.ring_head++;
    for (int line = 0; line < 64; line++) begin
      env.flash.write_block_line(saturated, line, content_line(same, line));
    end
    digest = env.image.digest_of_content(0, same);
    bucket = digest & (buckets - 1);
    entry = '0;
    entry[255:0] = digest;
    entry[295:256] = saturated;
    entry[300] = 1'b1;
    env.dram.poke_line(env.cfg.index_base + 256 * bucket, entry);
    block = '0;
    block[31:0] = 32'hffff_fffe;
    block[37:36] = 2'd1;
    block[67:38] = bucket;
    env.dram.poke_qword(env.cfg.blk_table_base + 16 * saturated, block[63:0]);
    env.dram.poke_qword(env.cfg.blk_table_base + 16 * saturated + 8, block[127:64]);
    env.dram.poke_qword(env.cfg.ns[0].l2p_base, {22'd0, 2'd2, 40'(saturated)});
    env.store.settled[env.store.key(0, 0)] = same;
    env.image.count_offset[saturated] = 64'hffff_fffe - 1;
    env.image.expect_indexed = 0;
    env.bring_up(1, 0);

    // Count reaches 2^32 - 1
    env.write_chunks(1, 1, 1, '{same});
    env.quiesce_and_check();
    mapped = env.l2p(1, 1);
    block  = env.block_entry(saturated);
    expect_equal("block of the duplicate before saturation", mapped[39:0], saturated);
    expect_equal("count at saturation", block[31:0], 32'hffff_ffff);

    // A hit on the saturated block stores a new block and re-indexes
    env.write_chunks(1, 1, 2, '{same});
    env.quiesce_and_check();
    mapped = env.l2p(1, 2);
    fresh  = mapped[39:0];
    block  = env.block_entry(fresh);
    expect_true("duplicate of a saturated block shares it", fresh != saturated);
    expect_equal("count of the replacement block", block[31:0], 1);
    expect_equal("block indexed for the digest", indexed_block(0, digest), fresh);
    block = env.block_entry(saturated);
    expect_equal("count of the saturated block after the replacement", block[31:0], 32'hffff_ffff);

    env.write_chunks(1, 1, 3, '{same});
    env.quiesce_and_check();
    mapped = env.l2p(1, 3);
    expect_equal("block of a duplicate after the replacement", mapped[39:0], fresh);

    // Overwrite and deallocate two chunks of the saturated block
    env.write_chunks(1, 1, 0, '{unique_content()});
    cmd = env.make_dsm(1, 1, '{64'd1}, '{1});
    env.host.submit(cmd);
    env.quiesce_and_check();
    block = env.block_entry(saturated);
    expect_equal("count of the saturated block after two releases", block[31:0], 32'hffff_fffd);
    block = env.block_entry(fresh);
    expect_equal("count of the replacement block", block[31:0], 2);
    read_back(1, 0, 4);
    env.quiesce_and_check();
  endtask

  // Chunks A and B share block X. Deallocate of A, a write of X's content
  // to C and an overwrite of B run together, in every order and at random
  task dealloc_race();
    int unsigned orders[6][3] = '{
        '{0, 1, 2},
        '{0, 2, 1},
        '{1, 0, 2},
        '{1, 2, 0},
        '{2, 0, 1},
        '{2, 1, 0}
    };
    env.bring_up(3);
    for (int round = 0; round < 18; round++) begin
      content_t shared = unique_content();
      longint unsigned base = 8 * round;
      cbg_host_cmd cmds[3];
      int unsigned order[3];
      int unsigned running = 3;
      env.write_chunks(1, 1, base, '{shared, shared});
      env.wait_all_done();
      cmds[0] = env.make_dsm(1, 1, '{base}, '{1});
      cmds[1] = env.make_write(2, 1, base + 2, '{shared});
      cmds[2] = env.make_write(3, 1, base + 1, '{unique_content()});
      order = orders[round%6];
      for (int i = 0; i < 3; i++) begin
        automatic cbg_host_cmd cmd = cmds[order[i]];
        automatic int unsigned delay = round < 6 ? 0 : round < 12 ? 40 * i : env.rng.range(0, 300);
        fork
          submit_after(cmd, delay, running);
        join_none
      end
      wait (running == 0);
      env.wait_all_done();
      env.read_chunks(1 + round % 3, 1, base, 3);
      if (round % 6 == 5) env.quiesce_and_check();
    end
    env.quiesce_and_check();
  endtask

  // A small index fills its buckets and the overflow store; later unique
  // chunks are stored unindexed and read back
  task index_full();
    content_t written[$];
    logic [63:0] mapped;
    logic [63:0] first;
    logic [127:0] block;
    int unsigned full_entries;
    int unsigned indexed = 'hffff;
    int unsigned unindexed = 'hffff;
    env.cfg.index_log2_buckets = 2;
    env.image.expect_indexed = 0;
    env.bring_up(2);
    full_entries = 4 * 4 + env.cfg.overflow_entries;
    for (int i = 0; i < 120; i += 4) begin
      content_t contents[$];
      for (int c = 0; c < 4; c++) contents.push_back(unique_content());
      written = {written, contents};
      env.write_chunks(1 + (i / 4) % 2, 1, i, contents);
    end
    env.quiesce_and_check();
    expect_equal("index entries with the table full", index_entries(), full_entries);
    expect_true("table_full event not raised", event_count(cbg_regs_pkg::EvtTableFull) > 0);

    foreach (written[i]) begin
      mapped = env.l2p(1, i);
      block  = env.block_entry(mapped[39:0]);
      if (block[37:36] != 0 && indexed == 'hffff) indexed = i;
      if (block[37:36] == 0 && unindexed == 'hffff) unindexed = i;
    end
    expect_true("no chunk was indexed", indexed != 'hffff);
    expect_true("no chunk was stored unindexed", unindexed != 'hffff);
    if (indexed == 'hffff || unindexed == 'hffff) return;

    // An indexed content is still shared, an unindexed one gets a new block
    env.write_chunks(1, 1, 200, '{written[indexed]});
    env.write_chunks(2, 1, 201, '{written[unindexed]});
    for (int i = 0; i < 8; i++) env.write_chunks(1 + i % 2, 1, 210 + i, '{unique_content()});
    env.quiesce_and_check();
    mapped = env.l2p(1, 200);
    first  = env.l2p(1, indexed);
    expect_equal("block of a duplicate of an indexed chunk", mapped[39:0], first[39:0]);
    mapped = env.l2p(1, 201);
    first  = env.l2p(1, unindexed);
    expect_true("a duplicate of an unindexed chunk shares its block", mapped[39:0] != first[39:0]);
    expect_equal("index entries after more unique writes", index_entries(), full_entries);
    read_back(1, 0, 120);
    read_back(1, 200, 18);
    env.quiesce_and_check();
  endtask

  // Adjacent sector writes to one chunk from four queues at once. Every
  // sector written must be in the final content, whatever the order.
  task partial_merge_race();
    env.cfg.ns[3].enabled = 1;
    env.cfg.ns[3].lba_4k = 0;
    env.cfg.ns[3].size_lbas = 8 * 64;
    env.bring_up(4);
    for (int round = 0; round < 16; round++) begin
      int unsigned running = 0;
      longint unsigned chunks[$];
      while (chunks.size() < 3) begin
        longint unsigned pick = env.rng.range(0, 31);
        bit taken = 0;
        foreach (chunks[i]) if (chunks[i] == pick) taken = 1;
        if (!taken) chunks.push_back(pick);
      end
      foreach (chunks[k]) begin
        content_t options[$];
        content_t merged;
        int unsigned firsts[$];
        int unsigned counts[$];
        int unsigned sector = 0;
        env.store.candidates(3, chunks[k], tb_cycle, tb_cycle, options);
        merged = options[0];
        while (sector < 8) begin
          int unsigned count = env.rng.range(1, 3);
          if (sector + count > 8) count = 8 - sector;
          if (!env.rng.chance(20)) begin
            firsts.push_back(sector);
            counts.push_back(count);
            for (int s = sector; s < sector + count; s++)
            merged[s*32+:32] = {env.fresh_value(), 3'(s)} + 32'h2000_0000;
          end
          sector += count;
        end
        foreach (firsts[i]) begin
          automatic cbg_host_cmd cmd = new();
          automatic int unsigned delay = env.rng.range(0, 16);
          cmd.sqid = env.rng.range(1, 4);
          cmd.opcode = cbg_pkg::OpcWrite;
          cmd.nsid = 4;
          cmd.slba = chunks[k] * 8 + firsts[i];
          cmd.nlb = counts[i] - 1;
          cmd.lba_bytes = 512;
          cmd.bytes = 512 * counts[i];
          cmd.content.push_back(merged);
          running++;
          fork
            submit_after(cmd, delay, running);
          join_none
        end
      end
      wait (running == 0);
      env.wait_all_done();
      foreach (chunks[k]) begin
        cbg_host_cmd read = new();
        read.sqid = 1 + k;
        read.opcode = cbg_pkg::OpcRead;
        read.nsid = 4;
        read.slba = chunks[k] * 8;
        read.nlb = 7;
        read.lba_bytes = 512;
        read.bytes = 4096;
        env.host.submit(read);
      end

      // A read in flight with the next round could see a merge half done
      env.wait_all_done();
      if (round % 4 == 3) env.quiesce_and_check();
    end
    env.quiesce_and_check();
  endtask

  // Reads of one hot chunk from seven queues while it is overwritten. The
  // scoreboard takes each chunk whole from one content only.
  task hot_chunk_reads();
    longint unsigned hot = 5;
    int unsigned running = 8;
    env.bring_up(8);
    env.write_chunks(1, 1, hot, '{unique_content()});
    env.wait_all_done();
    fork
      begin
        for (int i = 0; i < 16; i++) begin
          wait_cycles(env.rng.range(100, 600));
          env.write_chunks(1, 1, hot, '{unique_content()});
        end
        running--;
      end
    join_none
    for (int q = 2; q <= 8; q++) begin
      automatic int unsigned qid = q;
      automatic cbg_rng local_rng = env.rng.fork_child();
      fork
        begin
          for (int i = 0; i < 32; i++) begin
            while (env.host.pending(qid) >= 4) @(negedge env.host_vif.clk);
            if (local_rng.chance(50)) env.read_chunks(qid, 1, hot, 1);
            else env.read_chunks(qid, 1, hot - 1, 3);
          end
          running--;
        end
      join_none
    end
    wait (running == 0);
    env.wait_all_done();
    $display("test: %0d read chunks overlapped a write", env.sb.overlapped_chunks);
    expect_true("no read overlapped a write of the hot chunk", env.sb.overlapped_chunks > 0);
    env.quiesce_and_check();
  endtask

  // An Asynchronous Event Request held by firmware does not keep the block
  // from idle when CC.EN is cleared
  task aer_cc_disable();
    cbg_host_cmd aer = new();
    logic [31:0] csts;
    int unsigned polls = 0;
    int unsigned waited = 0;
    bit traffic_done = 0;
    env.bring_up(2);
    aer.admin  = 1;
    aer.sqid   = 0;
    aer.opcode = 8'h0c;
    env.host.submit(aer);
    while (env.fw.held_slots.size() == 0 && waited < 20_000) begin
      wait_cycles(64);
      waited += 64;
    end
    expect_true("firmware never got the Asynchronous Event Request", env.fw.held_slots.size() == 1);
    fork
      begin
        env.random_traffic(24, 8, 80, 0, 30, 64, 2);
        traffic_done = 1;
      end
    join_none
    wait_cycles(env.rng.range(2_000, 6_000));
    env.bar.write(cbg_regs_pkg::BarCc, 32'h0046_0000);
    do begin
      wait_cycles(64);
      read_csts(csts);
    end while (csts[0] && ++polls < 3000);
    if (csts[0]) begin
      logic [31:0] status;
      logic [31:0] count;
      env.fw.read(cbg_regs_pkg::CsrStatus, status);
      sq_count(0, count);
      $display("test: STATUS %h, admin SQ holds %0d slots, %0d host commands open", status, count,
               env.host.pending());
    end
    expect_true("CSTS.RDY still set after CC.EN = 0 with an AER held", !csts[0]);
    if (csts[0]) return;
    expect_equal("held commands released", env.fw.released, 1);
    wait_cycles(4096);
    expect_true("the released AER got a CQE", !aer.done);
    for (int qid = 1; qid <= 2; qid++) env.host.abandon(qid);
    env.host.abandon(0);
    tb_epoch++;
    wait (traffic_done);
    env.host.reset();
    env.bring_up(2, 0, 1, 0);
    read_back(1, 0, 64);
    env.quiesce_and_check();
  endtask

  // The shared slot pool is full of writes held in the back end; an admin
  // command still completes at once
  task admin_pool_full();
    logic [31:0] count;
    logic [31:0] dw0;
    logic [31:0] held = 0;
    longint unsigned start;
    env.cfg.shared_slots = 16;
    env.bring_up(2);
    env.flash.latency_min = 20_000;
    env.flash.latency_max = 20_000;
    for (int i = 0; i < 48; i++) env.write_chunks(1 + i % 2, 1, i, '{unique_content()});
    wait_cycles(3000);
    for (int qid = 1; qid <= 2; qid++) begin
      sq_count(qid, count);
      held += count;
    end
    expect_equal("slots held with the pool full (floor plus shared pool)", held,
                 env.cfg.ns[0].slot_floor + env.cfg.shared_slots);
    start = tb_cycle;
    env.admin(8'h09, 32'h0000_0007, 32'h0003_0003, 0, dw0);
    $display("test: admin command took %0d cycles with the pool full", tb_cycle - start);
    expect_true("admin command waited for the full slot pool", tb_cycle - start < 5000);
    env.flash.latency_min = 50;
    env.flash.latency_max = 400;
    env.wait_all_done();
    env.quiesce_and_check();
    read_back(1, 0, 48);
    env.quiesce_and_check();
  endtask

  // Every command check, each on its own command, next to valid commands.
  // None of the failing commands may change a chunk.
  task command_checks();
    cbg_host_cmd cmd;
    cbg_host_cmd reads[$];
    content_t contents[$];
    env.sb.invalid_allowed = 1;
    env.cfg.ns[4].enabled = 1;
    env.cfg.ns[4].slot_floor = 0;
    env.cfg.ns[4].slot_cap = 0;
    env.bring_up(2);
    for (int i = 0; i < 8; i++) contents.push_back(unique_content());
    env.write_chunks(1, 1, 0, contents);
    env.quiesce_and_check();

    // Opcode, fused, PSDT
    cmd = env.make_write(1, 1, 0, '{unique_content()});
    cmd.opcode = 8'h7f;
    env.host.submit(cmd);
    cmd = env.make_write(1, 1, 1, '{unique_content()});
    cmd.fuse = 2'd1;
    env.host.submit(cmd);
    cmd = env.make_write(2, 1, 2, '{unique_content()});
    cmd.psdt = 2'd1;
    env.host.submit(cmd);
    cmd = env.make_read(2, 1, 2, 1);
    cmd.psdt = 2'd2;
    env.host.submit(cmd);

    // Namespaces: 0, past 32, disabled, and one that can never hold a slot
    foreach (contents[i]) begin
      int unsigned nsid = i % 4 == 0 ? 0 : i % 4 == 1 ? 33 : i % 4 == 2 ? 6 : 5;
      cmd = env.make_write(1 + i % 2, nsid, i, '{unique_content()});
      env.host.submit(cmd);
    end
    cmd = env.make_flush(1, 0);
    env.host.submit(cmd);

    // Ranges, over MDTS, PRP1 offset
    cmd = env.make_write(1, 1, env.cfg.ns[0].size_lbas - 1, '{unique_content(), unique_content()});
    env.host.submit(cmd);
    cmd = env.make_read(2, 1, env.cfg.ns[0].size_lbas, 1);
    env.host.submit(cmd);
    cmd = new();
    cmd.sqid = 1;
    cmd.opcode = cbg_pkg::OpcWriteZeroes;
    cmd.nsid = 1;
    cmd.slba = env.cfg.ns[0].size_lbas - 2;
    cmd.nlb = 4;
    env.host.submit(cmd);
    cmd = env.make_dsm(2, 1, '{64'd0, env.cfg.ns[0].size_lbas - 2}, '{3, 4});
    env.sb.forced[cmd.serial] = cbg_pkg::StsLbaOutOfRange;
    env.host.submit(cmd);
    begin
      content_t many[$];
      for (int i = 0; i < (1 << env.cfg.mdts_log2) + 1; i++) many.push_back(contents[i%8]);
      cmd = env.make_write(1, 1, 0, many);
      env.host.submit(cmd);
    end
    cmd = env.make_write(2, 1, 3, '{unique_content()});
    env.host.build_prps(cmd);
    cmd.prp1 += 2;
    env.host.submit(cmd);

    // A PRP list entry with an offset, on a read so that chunks before it
    // change nothing
    cmd = env.make_read(1, 1, 0, 4);
    env.host.zero_offset_percent = 100;
    env.host.short_list_percent = 0;
    env.host.build_prps(cmd);
    env.mem.write_qword(cmd.prp2 + 8, cmd.pages[2] + 64);
    env.sb.forced[cmd.serial] = cbg_pkg::StsInvalidPrpOffset;
    env.host.submit(cmd);

    // Valid commands in between still complete
    env.read_chunks(1, 1, 0, 8);
    env.read_chunks(2, 1, 4, 4);
    env.wait_all_done();
    env.quiesce_and_check();
    foreach (env.sb.status_seen[status])
    $display("test: status %03h seen %0d times", status, env.sb.status_seen[status]);
    expect_equal("Namespace Not Ready completions",
                 env.sb.status_seen.exists(
                 11'h082
                 ) ? env.sb.status_seen[11'h082] : 0, 2);
    read_back(1, 0, 8);
    env.quiesce_and_check();
  endtask

  // FUA writes and Flushes in random traffic with DRAM reordering and
  // back-pressure, each checked against the DRAM image at its completion
  task fua_flush_random();
    env.sb.check_durability = 1;
    env.fua_percent = 30;
    env.dram.jitter = 40;
    env.dram.ar_ready_percent = 70;
    env.dram.aw_ready_percent = 70;
    env.dram.w_ready_percent = 70;
    env.host_axi.b_ready_percent = 70;
    env.flash.cmd_ready_percent = 60;
    env.host.doorbell_batch_percent = 20;
    env.bring_up(4);
    for (int round = 0; round < 2; round++) begin
      env.random_traffic(48, 16, 60, 6, 30, 128, 3);
      env.quiesce_and_check();
    end
    $display("test: %0d FUA writes and %0d Flushes checked, %0d writes covered",
             env.sb.fua_completed, env.sb.flush_completed, env.sb.durable_writes.size());
    expect_true("no FUA write completed", env.sb.fua_completed > 0);
    expect_true("no Flush completed", env.sb.flush_completed > 0);
  endtask

  // Unplanned reset right after the CQE of a FUA write, then of a Flush.
  // The DRAM image must name the data of every write they made durable.
  task reset_after_fua();
    for (int round = 0; round < 2; round++) begin
      int unsigned goal;
      bit traffic_done = 0;
      env.sb.check_durability = 1;
      env.sb.durable_writes.delete();
      env.fua_percent = round == 0 ? 25 : 0;
      env.bring_up(4);
      goal = round == 0 ? env.sb.fua_completed + 4 : env.sb.flush_completed + 1;
      fork
        begin
          if (round == 0) env.random_traffic(64, 16, 80, 0, 30, 256, 3);
          else begin
            env.random_traffic(16, 16, 90, 0, 30, 256, 3);
            env.host.submit(env.make_flush(1, 1));
            env.random_traffic(32, 16, 80, 0, 30, 256, 3);
          end
          traffic_done = 1;
        end
      join_none
      while ((round == 0 ? env.sb.fua_completed : env.sb.flush_completed) < goal) begin
        @(negedge env.host_vif.clk);
        if (traffic_done && env.host.pending() == 0) break;
      end
      expect_true("no FUA write or Flush completed before the reset",
                  (round == 0 ? env.sb.fua_completed : env.sb.flush_completed) >= goal);
      env.pulse_reset(env.rng.range(1, 8));
      $display("test: reset at cycle %0d, %0d writes must be durable", tb_cycle,
               env.sb.durable_writes.size());
      foreach (env.sb.durable_writes[i]) begin
        cbg_durable_write durable = env.sb.durable_writes[i];
        env.image.check_durable(durable.ns, durable.chunk, durable.write,
                                {durable.what, " after reset"}, 0);
      end
      wait (traffic_done);
      env.store.abandon_in_flight();
      env.sb.open_cmds.delete();
      env.sb.open_writes.delete();
      env.sb.check_durability = 0;
    end
    env.fua_percent = 0;
    env.bring_up(4);
    env.random_traffic(16, 8, 70, 0, 30, 256, 3);
    env.quiesce_and_check();
  endtask

  function longint unsigned completed_bytes();
    longint unsigned total = 0;
    foreach (env.host.completed_bytes[nsid]) total += env.host.completed_bytes[nsid];
    return total;
  endfunction

  function longint unsigned completed_writes();
    longint unsigned total = 0;
    foreach (env.host.completed_cmds[nsid]) total += env.host.completed_cmds[nsid];
    return total;
  endfunction

  // Two Flushes from different namespaces beside a stream of unique writes
  task flush_throughput();
    cbg_host_cmd flushes[2];
    longint unsigned start;
    longint unsigned bytes_before;
    int unsigned running = 4;
    env.sb.check_durability = 1;
    env.flash.full_rate();
    env.bring_up(4);
    for (int q = 1; q <= 4; q++) begin
      automatic int unsigned qid = q;
      fork
        begin
          for (int i = 0; i < 64; i++) begin
            while (env.host.pending(qid) >= 16) @(negedge env.host_vif.clk);
            env.write_chunks(qid, 1 + (qid - 1) % 2, 256 * (qid - 1) + 2 * i,
                             '{unique_content(), unique_content()});
          end
          running--;
        end
      join_none
    end
    while (completed_writes() < 48) @(negedge env.host_vif.clk);
    start = tb_cycle;
    bytes_before = completed_bytes();
    flushes[0] = env.make_flush(1, 1);
    flushes[1] = env.make_flush(2, 2);
    env.host.submit(flushes[0]);
    env.host.submit(flushes[1]);
    wait (running == 0);
    env.wait_all_done();
    foreach (flushes[i]) begin
      $display("test: Flush of ns %0d took %0d cycles", flushes[i].nsid,
               flushes[i].complete_cycle - flushes[i].submit_cycle);
    end
    $display("test: unique writes ran at %0.2f bytes per cycle beside the Flushes",
             real'(completed_bytes() - bytes_before) /
             real'(tb_cycle - start));
    $display("test: %0d writes completed before a Flush were checked",
             env.sb.durable_writes.size());
    expect_equal("Flushes checked for durability", env.sb.flush_completed, 2);
    expect_true("no write completed before a Flush", env.sb.durable_writes.size() > 0);
    env.quiesce_and_check();
  endtask
