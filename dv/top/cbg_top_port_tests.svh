// Queue table, statistics, constant-time share and token bucket tests at the
// ports, included in the body of cbg_top_tests

  // Written before the waits of one test and read after them
  cbg_host_cmd port_cmds[$];

  // Returns 0 for a name that is not one of these tests
  task automatic run_port_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "cq_word3_alone": cq_word3_alone();
      "admin_stats": admin_stats();
      "ct_share_change": ct_share_change();
      "bucket_rate_change": bucket_rate_change();
      default: found = 1'b0;
    endcase
  endtask

  // Helpers
  function int unsigned open_count(cbg_host_cmd cmds[$]);
    int unsigned open = 0;
    foreach (cmds[i]) if (!cmds[i].done) open++;
    return open;
  endfunction

  // Waits at most `limit` cycles for every command, and reports the ones
  // still open
  task wait_port_cmds(string what, cbg_host_cmd cmds[$], int unsigned limit, output bit all_done);
    int unsigned waited = 0;
    forever begin
      if (open_count(cmds) == 0 || waited >= limit) break;
      @(negedge env.host_vif.clk);
      if (++waited % 1024 == 0) env.host.ring_all();
    end
    all_done = open_count(cmds) == 0;
    if (!all_done) begin
      failures++;
      foreach (cmds[i]) begin
        if (!cmds[i].done)
          $error("test: %s, %s still open after %0d cycles", what, cmds[i].describe(), limit);
      end
    end
  endtask

  function longint unsigned interrupts_on(int unsigned vector);
    return env.host.interrupts.exists(vector) ? env.host.interrupts[vector] : 0;
  endfunction

  // Every entry of a CQ's memory as the host sees it
  function void cq_memory(int unsigned qid, output logic [127:0] entries[$]);
    cbg_host_cq cq = env.host.cqs[qid];
    entries.delete();
    for (int i = 0; i < cq.entries; i++) begin
      entries.push_back(
          {env.mem.read_qword(cq.base + 16 * i + 8), env.mem.read_qword(cq.base + 16 * i)});
    end
  endfunction

  function void check_cq_unchanged(int unsigned qid, logic [127:0] earlier[$], string when);
    logic [127:0] now[$];
    cq_memory(qid, now);
    foreach (now[i]) begin
      if (now[i] !== earlier[i]) begin
        failures++;
        $error("test: %s, CQ %0d entry %0d changed from %h to %h", when, qid, i, earlier[i],
               now[i]);
      end
    end
  endfunction

  // The host drops what it knew of a CQ's pointers, as after creating it anew
  function void restart_host_cq(int unsigned qid);
    cbg_host_cq cq = env.host.cqs[qid];
    for (int i = 0; i < cq.entries; i++) begin
      env.mem.write_qword(cq.base + 16 * i, '0);
      env.mem.write_qword(cq.base + 16 * i + 8, '0);
    end
    cq.head = 0;
    cq.phase = 1;
    cq.written = 0;
    cq.consumed = 0;
    cq.issued.delete();
  endfunction

  task settle_interrupts();
    repeat (2048) @(negedge env.host_vif.clk);
    env.host.check_interrupts_settled();
  endtask

  // One-chunk Reads of namespace 1 on one SQ, at once
  task port_reads(int unsigned qid, longint unsigned first_lba, int unsigned count,
                  output cbg_host_cmd cmds[$]);
    cmds.delete();
    for (int i = 0; i < count; i++) begin
      cbg_host_cmd cmd = env.make_read(qid, 1, first_lba + i, 1);
      env.host.submit(cmd);
      cmds.push_back(cmd);
    end
  endtask

  // CQs 0 to 4 are created in that order, words 0 to 3 each, so that CQ 4's
  // words 0 to 2 are the last written. Word 3 of CQ 2 is then written alone
  // to stop and restart it, to turn its interrupts off and to turn them on
  // again. Its CQEs must go to its own memory at its own tail and signal its
  // own vector, and CQ 4's memory must stay as it was.
  task cq_word3_alone();
    logic [127:0] cq4_before[$];
    cbg_host_cq cq2;
    longint unsigned requests;
    bit all_done;
    env.bring_up(4);
    cq2 = env.host.cqs[2];
    expect_equal("vector of CQ 2", cq2.vector, 2);
    expect_equal("vector of CQ 4", env.host.cqs[4].vector, 4);
    env.write_chunks(1, 1, 0,
                     '{unique_content(), unique_content(), unique_content(), unique_content()});
    env.quiesce_and_check();
    cq_memory(4, cq4_before);

    // Four Reads before the restart
    port_reads(2, 0, 4, port_cmds);
    wait_port_cmds("Reads on SQ 2 before the restart", port_cmds, 50_000, all_done);
    expect_equal("CQEs written to CQ 2 before the restart", cq2.written, 4);
    settle_interrupts();

    // Stop and restart by word 3 alone
    cq2.enabled = 0;
    env.fw.write_cq_word3(2, 1, cq2.coalesce_count, cq2.coalesce_time, 0);
    repeat (200) @(negedge env.host_vif.clk);
    env.fw.write_cq_word3(2, 1, cq2.coalesce_count, cq2.coalesce_time, 1);
    restart_host_cq(2);
    cq2.enabled = 1;
    requests = interrupts_on(2);
    port_reads(2, 0, 3, port_cmds);
    wait_port_cmds("Reads on SQ 2 after the restart", port_cmds, 50_000, all_done);
    check_cq_unchanged(4, cq4_before, "after the restart of CQ 2");
    if (!all_done) $fatal(1, "test: CQ 2 lost its CQEs after its word 3 was written alone");
    expect_equal("CQEs written to CQ 2 after the restart", cq2.written, 3);
    settle_interrupts();
    expect_true("MSI-X on vector 2 after the restart", interrupts_on(2) > requests);

    // Interrupts off on the enabled CQ by word 3 alone
    requests = interrupts_on(2);
    cq2.irq  = 0;
    env.fw.write_cq_word3(2, 0, cq2.coalesce_count, cq2.coalesce_time, 1);
    port_reads(2, 0, 4, port_cmds);
    wait_port_cmds("Reads on SQ 2 with interrupts off", port_cmds, 50_000, all_done);
    check_cq_unchanged(4, cq4_before, "with the interrupts of CQ 2 off");
    if (!all_done) $fatal(1, "test: CQ 2 lost its CQEs after its interrupts were turned off");
    expect_equal("CQEs written to CQ 2 with interrupts off", cq2.written, 7);
    repeat (2048) @(negedge env.host_vif.clk);
    expect_equal("MSI-X requests on vector 2 with interrupts off", interrupts_on(2), requests);

    // Interrupts on again
    cq2.irq = 1;
    env.fw.write_cq_word3(2, 1, cq2.coalesce_count, cq2.coalesce_time, 1);
    port_reads(2, 1, 2, port_cmds);
    wait_port_cmds("Reads on SQ 2 with interrupts on again", port_cmds, 50_000, all_done);
    check_cq_unchanged(4, cq4_before, "with the interrupts of CQ 2 on again");
    if (!all_done) $fatal(1, "test: CQ 2 lost its CQEs after its interrupts were turned on again");
    expect_equal("CQEs written to CQ 2 with interrupts on again", cq2.written, 9);
    settle_interrupts();
    expect_true("MSI-X on vector 2 with interrupts on again", interrupts_on(2) > requests);
    env.quiesce_and_check();
    check_cq_unchanged(4, cq4_before, "at the end");
  endtask

  // One admin command through the host's admin SQ, waited for
  task admin_command(logic [7:0] opcode, logic [31:0] cdw10, logic [31:0] cdw11,
                     output cbg_pkg::status_t status, output logic [31:0] dw0);
    cbg_host_cmd cmds[$];
    cbg_host_cmd cmd = new();
    bit all_done;
    cmd.admin  = 1;
    cmd.sqid   = 0;
    cmd.opcode = opcode;
    cmd.cdw10  = cdw10;
    cmd.cdw11  = cdw11;
    env.host.submit(cmd);
    cmds.push_back(cmd);
    wait_port_cmds("admin command", cmds, 100_000, all_done);
    if (!all_done) $fatal(1, "test: admin opcode %02h not completed", opcode);
    status = cmd.status;
    dw0 = cmd.dw0;
  endtask

  function void check_io_counters(string when, longint unsigned done_count,
                                  longint unsigned error_count, longint unsigned done_expected,
                                  longint unsigned error_expected);
    $display("test: %s, cmd_done reads %0d and cmd_error %0d, expected %0d and %0d", when,
             done_count, error_count, done_expected, error_expected);
    expect_equal({when, ", cmd_done"}, done_count, done_expected);
    expect_equal({when, ", cmd_error"}, error_count, error_expected);
  endfunction

  // 22 admin commands and no I/O command: bring-up's Set Features and queue
  // creation, then Get and Set Features, one Set Features failing with
  // Feature Identifier Not Saveable (1/0Dh). cmd_done and cmd_error must
  // stay at 0. I/O commands, one past the end of its namespace, then count
  // exactly, with an admin command among them.
  task admin_stats();
    int unsigned admin_total = 22;
    int unsigned saved_at = 15;
    int unsigned failed_seen = 0;
    longint unsigned done_count;
    longint unsigned error_count;
    cbg_pkg::status_t status;
    logic [31:0] dw0;
    cbg_host_cmd bad_read;
    int unsigned io_cmds = 0;
    env.bring_up(1);
    for (int i = env.fw.admin_handled; i < admin_total; i++) begin
      if (i == saved_at) begin
        admin_command(8'h09, 32'h8000_0007, 32'h007f_007f, status, dw0);
        expect_equal("status of Set Features with save", status, {3'd1, 8'h0d});
        if (status == {3'd1, 8'h0d}) failed_seen++;
      end else begin
        admin_command(i % 2 == 0 ? 8'h0a : 8'h09, 32'h0000_0007, 32'h007f_007f, status, dw0);
        expect_equal("status of Get or Set Features", status, 0);
        expect_equal("dword 0 of Get or Set Features", dw0, 32'h007f_007f);
      end
    end
    expect_equal("admin commands served by firmware", env.fw.admin_handled, admin_total);
    expect_equal("admin commands failed with 1/0Dh", failed_seen, 1);
    repeat (256) @(negedge env.host_vif.clk);
    env.fw.read_stat(cbg_regs_pkg::StatCmdDone, done_count);
    env.fw.read_stat(cbg_regs_pkg::StatCmdError, error_count);
    check_io_counters("after 22 admin commands", done_count, error_count, 0, 0);

    // I/O completions, one of them LBA Out of Range
    env.write_chunks(1, 1, 0, '{unique_content(), unique_content()});
    env.write_chunks(1, 1, 2, '{unique_content(), unique_content()});
    io_cmds += 2;
    env.wait_all_done();
    env.read_chunks(1, 1, 0, 4);
    io_cmds++;
    admin_command(8'h0a, 32'h0000_0007, 32'h0, status, dw0);
    expect_equal("status of Get Features among I/O", status, 0);
    env.sb.invalid_allowed = 1;
    bad_read = env.make_read(1, 1, env.cfg.ns[0].size_lbas - 1, 2);
    env.host.submit(bad_read);
    io_cmds++;
    env.wait_all_done();
    env.sb.invalid_allowed = 0;
    expect_equal("status of the Read past the end", bad_read.status, cbg_pkg::StsLbaOutOfRange);
    env.host.submit(env.make_flush(1, 1));
    io_cmds++;
    env.quiesce_and_check();
    env.fw.read_stat(cbg_regs_pkg::StatCmdDone, done_count);
    env.fw.read_stat(cbg_regs_pkg::StatCmdError, error_count);
    check_io_counters("after the I/O commands", done_count, error_count, io_cmds, 1);
  endtask

  // Duplicate writes of one content each to fresh LBAs, at once
  task dup_writes(int unsigned qid, int unsigned nsid, longint unsigned first_lba,
                  content_t contents[$], output cbg_host_cmd cmds[$]);
    cmds.delete();
    foreach (contents[i]) begin
      cbg_host_cmd cmd = env.make_write(qid, nsid, first_lba + i, '{contents[i]});
      env.host.submit(cmd);
      cmds.push_back(cmd);
    end
  endtask

  function void check_none_done(string when, cbg_host_cmd cmds[$]);
    foreach (cmds[i]) begin
      if (cmds[i].done) begin
        failures++;
        $error("test: %s, %s completed after %0d cycles, before its hold ran out", when,
               cmds[i].describe(), cmds[i].complete_cycle - cmds[i].submit_cycle);
      end
    end
  endfunction

  function void check_done_after(string when, cbg_host_cmd cmds[$], longint unsigned cycle);
    foreach (cmds[i]) begin
      if (cmds[i].done && cmds[i].complete_cycle < cycle) begin
        failures++;
        $error("test: %s, %s completed at cycle %0d, before cycle %0d", when, cmds[i].describe(),
               cmds[i].complete_cycle, cycle);
      end
    end
  endfunction

  task write_seeds(int unsigned domain, int unsigned unique_seed, int unsigned dup_seed);
    env.cfg.dom[domain].ct_seed_unique = unique_seed;
    env.cfg.dom[domain].ct_seed_dup = dup_seed;
    env.fw.write(dom_reg(domain, cbg_regs_pkg::DomCtUnique), unique_seed);
    env.fw.write(dom_reg(domain, cbg_regs_pkg::DomCtDup), dup_seed);
  endtask

  // Domains 0 and 1 with share 4, constant-time mode and means of 20,000
  // cycles for unique chunks and 100 for duplicates, so each duplicate is
  // held about 19,900 cycles. Domain 0 holds four duplicates, its share is
  // lowered to 1, and a fifth duplicate releases the domain's oldest early.
  // A zero unique seed then ends the other holds. Domain 1 then holds four
  // duplicates within its share, which leave only once its own unique seed
  // is zero. Contents are stored by namespaces 2 (domain 0) and 3 (domain 1)
  // before the mode is on.
  task ct_share_change();
    int unsigned hash_wait = 8_000;
    int unsigned shares[int unsigned];
    content_t originals0[$];
    content_t originals1[$];
    cbg_host_cmd held0[$];
    cbg_host_cmd fifth[$];
    cbg_host_cmd remaining[$];
    cbg_host_cmd held1[$];
    longint unsigned start_stats[StatCount];
    longint unsigned end_stats[StatCount];
    longint unsigned early_start;
    longint unsigned early_end;
    int unsigned early0;
    int unsigned early1;
    int unsigned events_before;
    int unsigned released = 0;
    int unsigned waited = 0;
    longint unsigned seed_cycle;
    bit all_done;
    set_full_rate();
    env.bring_up(2);
    for (int i = 0; i < 8; i += 4) begin
      content_t contents[$];
      for (int c = 0; c < 4; c++) contents.push_back(unique_content());
      env.write_chunks(1, 2, i, contents);
      foreach (contents[c]) originals0.push_back(contents[c]);
      contents.delete();
      for (int c = 0; c < 4; c++) contents.push_back(unique_content());
      env.write_chunks(2, 3, i, contents);
      foreach (contents[c]) originals1.push_back(contents[c]);
    end
    env.quiesce_and_check();

    shares[0] = 4;
    shares[1] = 4;
    env.fw.write_ct_shares(shares);
    check_ct_shares("shares of domains 0 and 1 at 4");
    write_seeds(0, 20_000, 100);
    write_seeds(1, 20_000, 100);
    set_constant_time(0, 1);
    set_constant_time(2, 1);
    read_stats(start_stats);
    env.fw.read_stat(cbg_regs_pkg::StatCtEarly, early_start);
    events_before = ct_early_events();

    // Domain 0 holds four duplicates
    dup_writes(1, 1, 100, originals0[0:3], held0);
    repeat (hash_wait) @(negedge env.host_vif.clk);
    check_none_done("domain 0 with four held", held0);
    env.fw.read_ct_early(0, early0);
    expect_equal("DOM_CT_EARLY of domain 0 with four held", early0, 0);

    // Share 1, then a fifth duplicate pushes the oldest out
    env.fw.write_ct_share(0, 1);
    check_ct_shares("share of domain 0 at 1");
    repeat (500) @(negedge env.host_vif.clk);
    check_none_done("domain 0 after its share was lowered", held0);
    dup_writes(1, 1, 104, originals0[4:4], fifth);
    forever begin
      if (open_count(held0) < 4 || waited >= 3 * hash_wait) break;
      @(negedge env.host_vif.clk);
      waited++;
    end
    repeat (500) @(negedge env.host_vif.clk);
    foreach (held0[i]) if (held0[i].done) released++;
    $display("test: the fifth duplicate of domain 0 released %0d held result(s) within %0d cycles",
             released, waited + 500);
    expect_equal("held results of domain 0 released by the fifth duplicate", released, 1);
    check_none_done("domain 0, the fifth duplicate", fifth);
    env.fw.read_ct_early(0, early0);
    expect_equal("DOM_CT_EARLY of domain 0 after the fifth duplicate", early0, 1);

    // A zero unique seed ends the holds of domain 0
    remaining = fifth;
    foreach (held0[i]) if (!held0[i].done) remaining.push_back(held0[i]);
    seed_cycle = tb_cycle;
    env.fw.write(dom_reg(0, cbg_regs_pkg::DomCtUnique), 0);
    wait_port_cmds("domain 0 after its unique seed was zeroed", remaining, 4 * hash_wait, all_done);
    check_done_after("domain 0 after its unique seed was zeroed", remaining, seed_cycle);
    expect_equal("holds of domain 0 ended by the zero seed", remaining.size(), 4);
    env.fw.read_ct_early(0, early0);
    expect_equal("DOM_CT_EARLY of domain 0 after its holds ended", early0, 1);

    // Domain 1 holds four duplicates within its share
    dup_writes(2, 3, 100, originals1[0:3], held1);
    repeat (hash_wait) @(negedge env.host_vif.clk);
    check_none_done("domain 1 with four held", held1);
    env.fw.read_ct_early(1, early1);
    expect_equal("DOM_CT_EARLY of domain 1 with four held", early1, 0);
    seed_cycle = tb_cycle;
    env.fw.write(dom_reg(1, cbg_regs_pkg::DomCtUnique), 0);
    wait_port_cmds("domain 1 after its unique seed was zeroed", held1, 4 * hash_wait, all_done);
    check_done_after("domain 1 after its unique seed was zeroed", held1, seed_cycle);

    // Counts
    repeat (256) @(negedge env.host_vif.clk);
    read_stats(end_stats);
    env.fw.read_stat(cbg_regs_pkg::StatCtEarly, early_end);
    env.fw.read_ct_early(0, early0);
    env.fw.read_ct_early(1, early1);
    $display(
        "test: chunk_held grew by %0d, held_cycles by %0d, ct_early by %0d, DOM_CT_EARLY reads %0d and %0d, %0d ct_early events",
        end_stats[StatChunkHeld] - start_stats[StatChunkHeld],
        end_stats[StatHeldCycles] - start_stats[StatHeldCycles], early_end - early_start, early0,
        early1, ct_early_events() - events_before);
    expect_equal("chunk_held growth", end_stats[StatChunkHeld] - start_stats[StatChunkHeld], 9);
    expect_equal("ct_early growth", early_end - early_start, 1);
    expect_equal("DOM_CT_EARLY of domain 0", early0, 1);
    expect_equal("DOM_CT_EARLY of domain 1", early1, 0);
    expect_true("held_cycles grew", end_stats[StatHeldCycles] > start_stats[StatHeldCycles]);
    expect_true("event ct_early seen", ct_early_events() > events_before);
    read_back(1, 100, 5);
    read_back(3, 100, 4, 2);
    env.quiesce_and_check();
  endtask

  // Byte level of a namespace, checked against the bucket's rules: never
  // above the burst, and moved only by whole chunks, as every rate, burst
  // and dispatch here is a multiple of 4,096 bytes. A dispatch needs a level
  // above zero and at most two more may follow it, so the level stays above
  // minus the largest three commands (`level_floor`). `low` is what the level
  // can have dropped to since its last reload.
  task sample_level(int unsigned ns, longint signed burst, longint signed level_floor,
                    longint signed low, output longint signed sample);
    logic [31:0] value;
    env.fw.read(ns_reg(ns, cbg_regs_pkg::NsByteTokens), value);
    sample = level(value);
    if (sample > burst || sample <= level_floor || sample < low || sample % 4096 != 0) begin
      failures++;
      $error(
          "test: namespace %0d byte level %0d at cycle %0d, expected a multiple of 4096 in (%0d, %0d] and at least %0d",
          ns + 1, sample, tb_cycle, level_floor, burst, low);
    end
  endtask

  function int unsigned done_writes(cbg_host_cmd cmds[$]);
    return cmds.size() - open_count(cmds);
  endfunction

  function longint unsigned open_bytes(cbg_host_cmd cmds[$]);
    longint unsigned bytes = 0;
    foreach (cmds[i]) if (!cmds[i].done) bytes += cmds[i].bytes;
    return bytes;
  endfunction

  // Table entries 0 to 3 (NSIDs 1 to 4) at 8,192 bytes per 256 cycles and
  // a burst of 24,576. Entry 1 (NSID 2) takes 24 writes, which its command
  // bucket keeps in its list once they are fetched, because a burst of 0
  // holds the command level at 0. Its byte bucket is then raised to 36,864
  // and 65,536 and its command rate set to 0, so the waiting writes drain the
  // byte level. All writes are of 4 KiB but the 16th, of 32 KiB, which
  // leaves with the level at 4,096 and takes it below zero. While it is below
  // zero the byte rate 4,096 and the byte burst 24,576 are written back to
  // back. Every write must complete with its data, and the level must keep
  // to the bucket's rules throughout.
  task bucket_rate_change();
    int unsigned writes = 24;
    int unsigned large_write = 15;
    longint signed level_floor = -(32_768 + 2 * 4096);
    longint unsigned lba = 0;
    longint unsigned pending;
    int unsigned samples = 0;
    int unsigned waited = 0;
    logic [31:0] value;
    longint signed sample;
    longint signed lowest;
    longint unsigned start_cycle;
    longint unsigned reload_cycle;
    bit all_done;
    set_full_rate();
    env.cfg.ns[3].enabled = 1;
    env.bring_up(1);
    for (int ns = 0; ns < 4; ns++) begin
      env.fw.write(ns_reg(ns, cbg_regs_pkg::NsByteBurst), 24_576);
      env.fw.write(ns_reg(ns, cbg_regs_pkg::NsByteRate), 8_192);
    end
    env.fw.write(ns_reg(1, cbg_regs_pkg::NsCmdBurst), 0);
    env.fw.write(ns_reg(1, cbg_regs_pkg::NsCmdRate), 1);
    sample_level(1, 24_576, level_floor, 24_576, sample);

    // All writes behind one doorbell, fetched while the command bucket holds them
    port_cmds.delete();
    env.host.doorbell_batch_percent = 100;
    for (int i = 0; i < writes; i++) begin
      content_t contents[$];
      cbg_host_cmd cmd;
      for (int c = 0; c < (i == large_write ? 8 : 1); c++) contents.push_back(unique_content());
      cmd = env.make_write(1, 2, lba, contents);
      env.host.submit(cmd);
      port_cmds.push_back(cmd);
      lba += contents.size();
    end
    env.host.doorbell_batch_percent = 0;
    env.host.ring_sq(1);
    start_cycle = tb_cycle;
    do begin
      repeat (64) @(negedge env.host_vif.clk);
      env.fw.write(cbg_regs_pkg::CsrSqCountQid, 1);
      env.fw.read(cbg_regs_pkg::CsrSqCount, value);
    end while (value[10:0] < writes && tb_cycle - start_cycle < 20_000);
    repeat (512) @(negedge env.host_vif.clk);
    env.fw.read(cbg_regs_pkg::CsrSqCount, value);
    $display("test: %0d writes fetched after %0d cycles, %0d of them complete", value[10:0],
             tb_cycle - start_cycle, done_writes(port_cmds));
    expect_equal("writes fetched and held by the command bucket", value[10:0], writes);
    expect_equal("writes complete while the command bucket holds them", done_writes(port_cmds), 0);
    sample_level(1, 24_576, level_floor, 24_576, sample);

    // Raised byte bucket and no command limit
    env.fw.write(ns_reg(1, cbg_regs_pkg::NsByteBurst), 65_536);
    env.fw.write(ns_reg(1, cbg_regs_pkg::NsByteRate), 36_864);
    env.fw.write(ns_reg(1, cbg_regs_pkg::NsCmdRate), 0);
    sample_level(1, 65_536, level_floor, 65_536 - longint'(open_bytes(port_cmds)), sample);
    lowest = sample;
    start_cycle = tb_cycle;
    forever begin
      if (lowest < 0 || open_count(port_cmds) == 0 || tb_cycle - start_cycle >= 20_000) break;
      sample_level(1, 65_536, level_floor, level_floor + 1, sample);
      samples++;
      if (sample < lowest) lowest = sample;
    end
    $display("test: namespace 2 byte level fell to %0d in %0d samples, %0d of %0d writes open",
             lowest, samples, open_count(port_cmds), writes);
    expect_true("namespace 2 byte level below zero before the rewrite", lowest < 0);

    // Rate and burst back to back
    pending = open_bytes(port_cmds);
    env.fw.write(ns_reg(1, cbg_regs_pkg::NsByteRate), 4_096);
    env.fw.write(ns_reg(1, cbg_regs_pkg::NsByteBurst), 24_576);
    reload_cycle = tb_cycle;
    lowest = 24_576;
    forever begin
      longint unsigned sampled = tb_cycle;
      if (open_count(port_cmds) == 0 || waited >= 256 * (pending / 4096 + 2) + 20_000) break;
      sample_level(1, 24_576, level_floor, 24_576 - longint'(pending), sample);
      if (sample < lowest) lowest = sample;
      waited += int'(tb_cycle - sampled);
    end
    $display(
        "test: %0d bytes of writes open at the rewrite, all done %0d cycles after it, lowest level %0d after it",
        pending, tb_cycle - reload_cycle, lowest);
    wait_port_cmds("writes of namespace 2", port_cmds, 1, all_done);
    env.quiesce_and_check();

    // A Read of 128 KiB, larger than the burst, takes the level far below
    // zero. With nothing else to dispatch, the level then rises by the new
    // rate once every 256 cycles.
    port_cmds.delete();
    port_cmds.push_back(env.make_read(1, 2, 0, 32));
    env.host.submit(port_cmds[0]);
    wait_port_cmds("Read of 128 KiB on namespace 2", port_cmds, 100_000, all_done);
    level_floor = -(131_072 + 2 * 4096);
    sample_level(1, 24_576, level_floor, level_floor + 1, sample);
    start_cycle = tb_cycle;
    repeat (1_024) @(negedge env.host_vif.clk);
    sample_level(1, 24_576, level_floor, sample, lowest);
    check_refills(sample, lowest, tb_cycle - start_cycle, 4_096, 24_576);
    env.quiesce_and_check();

    // Idle buckets refill to their bursts and stay there
    repeat (256 * ((24_576 - lowest) / 4096 + 4)) @(negedge env.host_vif.clk);
    for (int ns = 0; ns < 4; ns++) begin
      sample_level(ns, 24_576, level_floor, 24_576, sample);
    end
  endtask

  // Two levels `cycles` apart with no dispatch between them differ by the
  // rate times the refills in between, which is cycles / 256 rounded down or
  // up. A level at the burst may have been capped, so the check needs the
  // later one below it.
  function void check_refills(longint signed first, longint signed second, longint unsigned cycles,
                              longint signed rate, longint signed burst);
    longint signed low = first + rate * longint'(cycles / 256);
    longint signed high = first + rate * longint'((cycles + 255) / 256);
    $display("test: byte level rose from %0d to %0d in %0d cycles, expected %0d to %0d", first,
             second, cycles, low, high);
    if (second >= burst) begin
      failures++;
      $error("test: byte level reached its burst %0d, so the refills cannot be counted", burst);
    end else if (second < low || second > high) begin
      failures++;
      $error("test: byte level rose from %0d to %0d in %0d cycles, expected %0d to %0d", first,
             second, cycles, low, high);
    end
  endfunction
