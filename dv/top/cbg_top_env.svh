// Top-level environment: models, reference, bring-up and traffic

class cbg_top_env;
  cbg_rng rng;
  cbg_tb_config cfg;
  cbg_host_mem mem;
  cbg_host_axi host_axi;
  cbg_axil_master bar;
  cbg_axil_master mgmt;
  cbg_host_nvme host;
  cbg_dram_model dram;
  cbg_flash_model flash;
  cbg_fw_model fw;
  cbg_ref_store store;
  cbg_scoreboard sb;
  cbg_image_checker image;
  cbg_sgl_ref sgl_ref;
  virtual cbg_haxi_if host_vif;
  virtual cbg_reset_if reset_vif;

  int unsigned queues;
  int unsigned io_entries = 64;
  int unsigned next_value = 1;
  int unsigned quiesce_timeout = 400_000;

  // Share of random writes sent with FUA
  int unsigned fua_percent = 0;

  // Share of random commands sent with PSDT 01b or 10b
  int unsigned sgl_percent = 0;

  function new(virtual cbg_reset_if reset_vif, virtual cbg_haxi_if host_vif,
               virtual cbg_axil_if bar_vif, virtual cbg_axil_if mgmt_vif,
               virtual cbg_daxi_if #(.IdW(6)) dram_vif, virtual cbg_flash_if flash_vif,
               longint unsigned seed);
    this.host_vif = host_vif;
    this.reset_vif = reset_vif;
    rng = new(seed);
    cfg = new();
    mem = new(rng.fork_child());
    host_axi = new(host_vif, mem, rng.fork_child());
    bar = new("bar", bar_vif);
    mgmt = new("mgmt", mgmt_vif);
    host = new(mem, bar, rng.fork_child());
    host.axi = host_axi;
    host_axi.listener = host;
    dram = new(dram_vif, rng.fork_child());
    flash = new(flash_vif, rng.fork_child());
    fw = new(mgmt, cfg, dram, rng.fork_child());
    store = new();
    sb = new(cfg, store);
    sb.host = host;
    sb.flash = flash;
    host.sb = sb;
    image = new(cfg, dram, flash, store);
    sb.dram = dram;
    sb.image = image;
    sgl_ref = new(mem, host_axi);
    sb.sgl_ref = sgl_ref;

    // Default namespaces: 1 and 2 in domain 0, 3 in domain 1
    for (int ns = 0; ns < 3; ns++) begin
      cfg.ns[ns].enabled = 1;
      cfg.ns[ns].domain  = ns == 2 ? 1 : 0;
    end
  endfunction

  task start_models();
    fork
      host_axi.run();
      dram.run();
      flash.run();
    join_none
  endtask

  function void enter_reset();
    tb_epoch++;
    host_axi.in_reset = 1;
    dram.in_reset = 1;
    flash.in_reset = 1;
    host_axi.reset();
    dram.reset();
    flash.reset();
    bar.reset();
    mgmt.reset();
    host.reset();
    fw.controller_enabled = 0;
  endfunction

  // Every model port is ready in the first cycle out of reset
  function void leave_reset();
    host_axi.in_reset = 0;
    dram.in_reset = 0;
    flash.in_reset = 0;
    host_vif.arready = 1;
    host_vif.awready = 1;
    host_vif.wready = 1;
    host_vif.msix_ready = 1;
    dram.vif.arready = 1;
    dram.vif.awready = 1;
    dram.vif.wready = 1;
    flash.vif.cmd_ready = 1;
    flash.vif.wr_tready = 1;
  endfunction

  // Reset is asserted between clock edges, and the models drop whatever
  // they had outstanding, as the integrator must
  task pulse_reset(int unsigned cycles);
    @(negedge reset_vif.clk);
    #1;
    reset_vif.rst_n = 0;
    enter_reset();
    repeat (cycles) @(negedge reset_vif.clk);
    reset_vif.rst_n = 1;
    leave_reset();
  endtask

  // A write on both register ports in the first cycle after reset, then
  // read back
  task first_cycle_accesses(output logic [31:0] bar_value, output logic [31:0] mgmt_value);
    @(negedge reset_vif.clk);
    #1;
    reset_vif.rst_n = 0;
    enter_reset();
    repeat (4) @(negedge reset_vif.clk);
    reset_vif.rst_n = 1;
    leave_reset();
    fork
      bar.write(cbg_regs_pkg::BarAsqLo, 32'h1234_5000, 1);
      mgmt.write(cbg_regs_pkg::CsrEventEnable, 32'h0000_01ff, 1);
    join
    bar.read(cbg_regs_pkg::BarAsqLo, bar_value);
    mgmt.read(cbg_regs_pkg::CsrEventEnable, mgmt_value);
  endtask

  task start_services();
    fork
      fw.serve();
      host.poll_cqs();
      host.flush_doorbells();
    join_none
  endtask

  // Firmware start-up, host controller enable through BAR0, I/O queues
  // through admin commands
  task bring_up(int unsigned io_queues, bit format = 1, bit irq = 1, bit load = 1);
    logic [31:0] csts;
    logic [31:0] dw0;
    int unsigned polls = 0;
    queues = io_queues;
    if (format) begin
      fw.make_salts();
      fw.format_dram();
      store.clear();
    end
    fw.check_identity();
    fw.write_global();
    fw.write(cbg_regs_pkg::CsrEventEnable, (1 << cbg_regs_pkg::EventBits) - 1);
    foreach (cfg.dom[d]) fw.write_domain(d);
    foreach (cfg.ns[ns]) if (cfg.ns[ns].enabled) fw.write_namespace(ns);
    if (load) fw.load_ring(cfg.ring_head, cfg.ring_tail);
    fw.wait_idle();
    start_services();

    host.add_cq(0, 32, 0, irq);
    host.add_sq(0, 32, 0);
    bar.read(cbg_regs_pkg::BarCapLo, csts);
    if (csts !== 32'h1401_ffff) $error("env: CAP low reads %h, expected 1401ffff", csts);
    bar.read(cbg_regs_pkg::BarVs, csts);
    if (csts !== 32'h0002_0000) $error("env: VS reads %h, expected 00020000", csts);
    bar.write(cbg_regs_pkg::BarAqa, {4'd0, 12'd31, 4'd0, 12'd31});
    bar.write(cbg_regs_pkg::BarAsqLo, host.sqs[0].base[31:0]);
    bar.write(cbg_regs_pkg::BarAsqHi, host.sqs[0].base[63:32]);
    bar.write(cbg_regs_pkg::BarAcqLo, host.cqs[0].base[31:0]);
    bar.write(cbg_regs_pkg::BarAcqHi, host.cqs[0].base[63:32]);
    bar.write(cbg_regs_pkg::BarCc, 32'h0046_0001);
    do begin
      repeat (32) @(negedge host_vif.clk);
      bar.read(cbg_regs_pkg::BarCsts, csts);
      if (++polls > 2000) $fatal(1, "env: CSTS.RDY not set");
    end while (!csts[0]);
    host.enable_queues(0);

    // Set Features (number of queues) carries firmware's dword 0 back
    admin(8'h09, 32'h0000_0007, 32'h007f_007f, 0, dw0);
    if (dw0 !== 32'h007f_007f) $error("env: Set Features dword 0 is %h, expected 007f007f", dw0);

    for (int qid = 1; qid <= io_queues; qid++) begin
      host.add_cq(qid, io_entries, qid, irq);
      admin(8'h05, {16'(io_entries - 1), 16'(qid)}, {16'(qid), 14'd0, irq, 1'b1},
            host.cqs[qid].base, dw0);
      host.add_sq(qid, io_entries, qid);
      admin(8'h01, {16'(io_entries - 1), 16'(qid)}, {16'(qid), 13'd0, 2'd0, 1'b1},
            host.sqs[qid].base, dw0);
      host.enable_queues(qid);
    end
  endtask

  task admin(logic [7:0] opcode, logic [31:0] cdw10, logic [31:0] cdw11, longint unsigned prp1,
             output logic [31:0] dw0);
    cbg_host_cmd cmd = new();
    int unsigned waited = 0;
    cmd.admin  = 1;
    cmd.sqid   = 0;
    cmd.opcode = opcode;
    cmd.cdw10  = cdw10;
    cmd.cdw11  = cdw11;
    cmd.prp1   = prp1;
    host.submit(cmd);
    while (!cmd.done) begin
      @(negedge host_vif.clk);
      if (++waited > 100_000) $fatal(1, "env: admin opcode %02h not completed", opcode);
    end
    if (cmd.status != 0) $error("env: admin opcode %02h status %03h", opcode, cmd.status);
    dw0 = cmd.dw0;
  endtask

  // Commands
  function int unsigned fresh_value();
    return next_value++;
  endfunction

  function cbg_host_cmd make_write(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                                   content_t contents[$]);
    cbg_host_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = cbg_pkg::OpcWrite;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = contents.size() - 1;
    cmd.content = contents;
    cmd.bytes = 4096 * contents.size();
    return cmd;
  endfunction

  function cbg_host_cmd make_read(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                                  int unsigned chunks);
    cbg_host_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = cbg_pkg::OpcRead;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = chunks - 1;
    cmd.bytes = 4096 * chunks;
    return cmd;
  endfunction

  function cbg_host_cmd make_flush(int unsigned sqid, int unsigned nsid);
    cbg_host_cmd cmd = new();
    cmd.sqid   = sqid;
    cmd.opcode = cbg_pkg::OpcFlush;
    cmd.nsid   = nsid;
    return cmd;
  endfunction

  // Deallocate of LBA ranges; the whole chunks inside them become unmapped
  function cbg_host_cmd make_dsm(int unsigned sqid, int unsigned nsid, longint unsigned slbas[$],
                                 int unsigned lengths[$]);
    cbg_host_cmd cmd = new();
    longint unsigned page = mem.alloc_page();
    int unsigned per_chunk = cfg.ns[nsid-1].lba_4k ? 1 : 8;
    longint unsigned chunks[$];
    foreach (slbas[i]) begin
      mem.write_dword(page + 16 * i, 0);
      mem.write_dword(page + 16 * i + 4, lengths[i]);
      mem.write_qword(page + 16 * i + 8, slbas[i]);
      for (
          longint unsigned chunk = (slbas[i] + per_chunk - 1) / per_chunk;
          chunk < (slbas[i] + lengths[i]) / per_chunk;
          chunk++
      ) begin
        chunks.push_back(chunk);
      end
    end
    sb.zeroed[cmd.serial] = chunks;
    cmd.sqid   = sqid;
    cmd.opcode = cbg_pkg::OpcDsm;
    cmd.nsid   = nsid;
    cmd.prp1   = page;
    cmd.cdw10  = slbas.size() - 1;
    cmd.cdw11  = 32'h4;
    return cmd;
  endfunction

  task write_chunks(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                    content_t contents[$]);
    cbg_host_cmd cmd = make_write(sqid, nsid, slba, contents);
    host.submit(cmd);
  endtask

  task read_chunks(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                   int unsigned chunks);
    cbg_host_cmd cmd = make_read(sqid, nsid, slba, chunks);
    host.submit(cmd);
  endtask

  task wait_all_done();
    int unsigned waited = 0;
    while (host.pending() > 0) begin
      @(negedge host_vif.clk);
      if (++waited % 1024 == 0) host.ring_all();
      if (waited > quiesce_timeout) begin
        foreach (host.outstanding[qid, cid]) begin
          $display("env: open %s since cycle %0d", host.outstanding[qid][cid].describe(),
                   host.outstanding[qid][cid].submit_cycle);
        end
        $fatal(1, "env: %0d commands still open after %0d cycles", host.pending(), waited);
      end
    end
  endtask

  // Quiescent point: drain, stop fetch, idle, clean, then read the image
  task quiesce_and_check();
    wait_all_done();
    fw.set_fetch(1, 1);
    fw.wait_idle();
    fw.clean();
    fw.read_ring(cfg.ring_head, cfg.ring_tail);
    repeat (2048) @(negedge host_vif.clk);
    host.check_interrupts_settled();
    image.check();
    fw.set_fetch(1, 0);
  endtask

  // Random traffic on every I/O queue up to `depth` commands each
  task random_traffic(int unsigned commands_per_queue, int unsigned depth,
                      int unsigned write_percent, int unsigned flush_percent,
                      int unsigned dup_percent, int unsigned span, int unsigned max_chunks,
                      int unsigned namespaces = 3);
    int unsigned running = queues;
    for (int q = 1; q <= queues; q++) begin
      automatic int unsigned qid = q;
      fork
        begin
          queue_traffic(qid, commands_per_queue, depth, write_percent, flush_percent, dup_percent,
                        span, max_chunks, namespaces);
          running--;
        end
      join_none
    end

    // The models run as children of this process too, so wait fork would never return
    wait (running == 0);
  endtask

  task queue_traffic(int unsigned qid, int unsigned commands, int unsigned depth,
                     int unsigned write_percent, int unsigned flush_percent,
                     int unsigned dup_percent, int unsigned span, int unsigned max_chunks,
                     int unsigned namespaces);
    int unsigned epoch = tb_epoch;
    cbg_rng local_rng = rng.fork_child();
    for (int i = 0; i < commands; i++) begin
      int unsigned nsid = local_rng.range(1, namespaces);
      int unsigned chunks = local_rng.range(1, max_chunks);
      longint unsigned slba = local_rng.range(0, span - chunks);
      cbg_host_cmd cmd;
      while (host.pending(
          qid
      ) >= depth) begin
        @(negedge host_vif.clk);
        if (epoch != tb_epoch) return;
      end
      if (epoch != tb_epoch || !host.sqs.exists(qid)) return;
      if (local_rng.chance(flush_percent)) begin
        cmd = make_flush(qid, nsid);
      end else if (local_rng.chance(write_percent)) begin
        content_t contents[$];
        for (int c = 0; c < chunks; c++) begin
          if (local_rng.chance(2)) contents.push_back('0);
          else if (local_rng.chance(dup_percent))
            contents.push_back(content_of(local_rng.range(1, 16)));
          else contents.push_back(content_of(1000 + fresh_value()));
        end
        cmd = make_write(qid, nsid, slba, contents);
        if (fua_percent != 0) cmd.fua = local_rng.chance(fua_percent);
      end else begin
        cmd = make_read(qid, nsid, slba, chunks);
      end
      if (sgl_percent != 0 && local_rng.chance(sgl_percent))
        cmd.psdt = local_rng.chance(50) ? 1 : 2;
      host.submit(cmd);
    end
  endtask

  // Backdoor view of one L2P entry
  function logic [63:0] l2p(int unsigned nsid, longint unsigned chunk);
    return dram.peek_qword(cfg.ns[nsid-1].l2p_base + 8 * chunk);
  endfunction

  function logic [127:0] block_entry(longint unsigned block);
    return dram.peek_entry16(cfg.blk_table_base + 16 * block);
  endfunction

  function void report();
    int unsigned attempts[4] = '{0, 0, 0, 0};
    foreach (flash.faults[i]) if (!flash.faults[i].corrupt) attempts[flash.faults[i].attempt]++;
    sb.report();
    $display(
        "cover: %0d read ID switches, %0d DRAM reads reordered, %0d CQ wraps, %0d split windows",
        host_axi.read_switches, dram.reordered, host.cq_wraps, host.split_windows);
    $display(
        "cover: %0d chained PRP lists, %0d list offsets, %0d reads overlapping a write, %0d/%0d/%0d failed attempts 1/2/3",
        host.chained_lists, host.list_offsets, sb.overlapped_chunks, attempts[1], attempts[2],
        attempts[3]);
    $display(
        "cover: last image %0d used blocks, %0d shared references, %0d zero chunks, %0d net blocks freed",
        image.unique_seen, image.duplicate_seen, image.zero_seen, image.freed_seen);
    $display(
        "env: host %0d reads %0d writes, dram %0d line reads %0d line writes, flash %0d writes %0d reads %0d flushes",
        host_axi.reads_done, host_axi.writes_done, dram.line_reads, dram.line_writes, flash.writes,
        flash.reads, flash.flushes);
  endfunction
endclass
