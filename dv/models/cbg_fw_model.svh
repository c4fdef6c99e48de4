// Firmware model: tables, DRAM regions, admin commands, stop, idle and clean

class cbg_fw_model;
  localparam int unsigned StatusIdle = 0;
  localparam int unsigned StatusCleanBusy = 1;
  localparam int unsigned MboxSqePending = 0;
  localparam int unsigned MboxCplFull = 15;
  localparam int unsigned MboxLineBusy = 16;
  localparam int unsigned DmaStatusBusy = 0;
  localparam int unsigned DmaStatusDone = 1;
  localparam int unsigned DmaToHost = 16;
  localparam int unsigned LinesPerPage = 64;
  localparam logic [7:0] AdminIdentify = 8'h06;
  localparam logic [7:0] CnsController = 8'h01;
  localparam int unsigned SglsByte = 536;
  localparam int unsigned CstsCfs = 1;
  localparam logic [7:0] AdminAsyncEvent = 8'h0c;
  localparam int unsigned CtShareReset = cbg_pkg::CbgCfgFull.NumTags / 16;
  localparam int unsigned SetFeaturesSave = 31;
  localparam cbg_pkg::status_t StsFeatureNotSaveable = {3'd1, 8'h0d};

  cbg_axil_master mgmt;
  virtual cbg_axil_if vif;
  cbg_tb_config cfg;
  cbg_dram_model dram;
  cbg_rng rng;

  int unsigned admin_handled;
  longint unsigned sq_base[int unsigned];
  int unsigned sq_entries[int unsigned];
  int unsigned sq_cqid[int unsigned];
  int unsigned sq_prio[int unsigned];
  int unsigned events_seen[int unsigned];
  bit controller_enabled;
  logic [31:0] cc;

  // BUILD as read at start-up, the only source of what the block was built with
  logic [31:0] build;
  int unsigned identify_sent;

  // Fatal status seen with each error event, and cleared again when asked
  bit clear_cfs = 1;
  int unsigned cfs_seen;
  int unsigned cfs_missing;
  longint unsigned first_event_cycle[int unsigned];

  // Shares written since the last reset, by domain; the others read CtShareReset
  int unsigned ct_share[int unsigned];

  // Asynchronous Event Requests are held without a completion
  int unsigned held_slots[$];
  int unsigned released;
  int unsigned timeout = 200_000;

  function new(cbg_axil_master mgmt, cbg_tb_config cfg, cbg_dram_model dram, cbg_rng rng);
    this.mgmt = mgmt;
    this.vif  = mgmt.vif;
    this.cfg  = cfg;
    this.dram = dram;
    this.rng  = rng;
  endfunction

  task write(logic [15:0] addr, logic [31:0] data);
    mgmt.write(addr, data);
  endtask

  task read(logic [15:0] addr, output logic [31:0] data);
    mgmt.read(addr, data);
  endtask

  task write64(logic [15:0] addr, longint unsigned value);
    write(addr, value[31:0]);
    write(addr + 4, value[63:32]);
  endtask

  // Salts and midstates of every domain
  function void make_salts();
    foreach (cfg.dom[d]) begin
      bit [255:0] midstate;
      for (int word = 0; word < 8; word++) cfg.dom[d].salt[word*64+:64] = rng.next();
      cbg_sha_dpi_pkg::cbg_sha256_midstate(cfg.dom[d].salt, midstate);
      cfg.dom[d].midstate = midstate;
    end
  endfunction

  // Fresh metadata: empty index and L2P, every block free, ring in a shuffled order
  function void format_dram();
    longint unsigned order[$];
    dram.words.delete();
    for (longint unsigned block = 0; block < cfg.blk_count; block++) order.push_back(block);
    for (int i = order.size() - 1; i > 0; i--) begin
      int j = rng.range(0, i);
      longint unsigned swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    foreach (order[i]) dram.poke_qword(cfg.ring_base + 8 * i, order[i]);
    cfg.ring_head = 0;
    cfg.ring_tail = cfg.blk_count;
  endfunction

  task write_global();
    write64(cbg_regs_pkg::CsrIndexBaseLo, cfg.index_base);
    write(cbg_regs_pkg::CsrIndexBuckets, cfg.index_log2_buckets);
    write64(cbg_regs_pkg::CsrBlkTableLo, cfg.blk_table_base);
    write64(cbg_regs_pkg::CsrBlkCountLo, cfg.blk_count);
    write64(cbg_regs_pkg::CsrRingBaseLo, cfg.ring_base);
    write64(cbg_regs_pkg::CsrRingEntriesLo, cfg.ring_entries);
    write(cbg_regs_pkg::CsrGlbWrr, glb_wrr());
    write(cbg_regs_pkg::CsrSlotPool, slot_pool());
    write(cbg_regs_pkg::CsrSharedPool, shared_pool());
    write(cbg_regs_pkg::CsrGlbCtrl, glb_ctrl(0, 0));
  endtask

  task write_namespace(int unsigned ns);
    logic [15:0] base = cbg_regs_pkg::CsrNs + cbg_regs_pkg::NsStride * ns;
    cbg_ns_setup setup = cfg.ns[ns];
    write64(base + cbg_regs_pkg::NsSizeLo, setup.size_lbas);
    write64(base + cbg_regs_pkg::NsL2pLo, setup.l2p_base);
    write(base + cbg_regs_pkg::NsSlots, ns_slots(setup));
    write(base + cbg_regs_pkg::NsFloors, ns_floors(setup));
    write(base + cbg_regs_pkg::NsWeights, ns_weights(setup));
    write(base + cbg_regs_pkg::NsCtrl, ns_ctrl(setup));
  endtask

  task write_domain(int unsigned domain);
    logic [15:0] base = cbg_regs_pkg::CsrDom + cbg_regs_pkg::DomStride * domain;
    cbg_dom_setup setup = cfg.dom[domain];
    write(base + cbg_regs_pkg::DomWeight, dom_weight(setup));
    write(base + cbg_regs_pkg::DomMshr, dom_mshr(setup));
    write(base + cbg_regs_pkg::DomCtUnique, setup.ct_seed_unique);
    write(base + cbg_regs_pkg::DomCtDup, setup.ct_seed_dup);
    for (int word = 0; word < 8; word++) begin
      write(cbg_regs_pkg::CsrMidstate + cbg_regs_pkg::MidstateStride * domain + 4 * word,
            setup.midstate[255-32*word-:32]);
    end
  endtask

  // Lowered shares are written first, so that the sum never passes NumTags
  task write_ct_shares(int unsigned shares[int unsigned]);
    foreach (shares[domain]) begin
      if (shares[domain] < ct_share_of(domain)) write_ct_share(domain, shares[domain]);
    end
    foreach (shares[domain]) begin
      if (shares[domain] >= ct_share_of(domain)) write_ct_share(domain, shares[domain]);
    end
  endtask

  task write_ct_share(int unsigned domain, int unsigned share);
    write(dom_addr(domain, cbg_regs_pkg::DomCtShare), {23'd0, 9'(share)});
    ct_share[domain] = share;
  endtask

  function int unsigned ct_share_of(int unsigned domain);
    return ct_share.exists(domain) ? ct_share[domain] : CtShareReset;
  endfunction

  task read_ct_share(int unsigned domain, output int unsigned share);
    logic [31:0] value;
    read(dom_addr(domain, cbg_regs_pkg::DomCtShare), value);
    share = value[8:0];
  endtask

  task read_ct_early(int unsigned domain, output int unsigned count);
    logic [31:0] value;
    read(dom_addr(domain, cbg_regs_pkg::DomCtEarly), value);
    count = value[15:0];
  endtask

  task write_ct_early(int unsigned domain, int unsigned count);
    write(dom_addr(domain, cbg_regs_pkg::DomCtEarly), {16'd0, 16'(count)});
  endtask

  // Low word first, which latches the high half
  task read_stat(int unsigned index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read(cbg_regs_pkg::CsrStat + 16'(cbg_regs_pkg::StatStride * index), low);
    read(cbg_regs_pkg::CsrStat + 16'(cbg_regs_pkg::StatStride * index) + 4, high);
    value = {high[15:0], low};
  endtask

  task load_ring(longint unsigned head, longint unsigned tail);
    write64(cbg_regs_pkg::CsrRingLoadHeadLo, head);
    write64(cbg_regs_pkg::CsrRingLoadTailLo, tail);
    write(cbg_regs_pkg::CsrRingLoad, 1);
  endtask

  task read_ring(output longint unsigned head, output longint unsigned tail);
    logic [31:0] low;
    logic [31:0] high;
    read(cbg_regs_pkg::CsrRingHeadLo, low);
    read(cbg_regs_pkg::CsrRingHeadHi, high);
    head = {high, low};
    read(cbg_regs_pkg::CsrRingTailLo, low);
    read(cbg_regs_pkg::CsrRingTailHi, high);
    tail = {high, low};
  endtask

  task wait_status(int unsigned bit_index, bit value, string what);
    logic [31:0] status;
    int unsigned polls = 0;
    forever begin
      read(cbg_regs_pkg::CsrStatus, status);
      if (status[bit_index] == value) break;
      repeat (16) @(negedge vif.clk);
      polls += 17;
      if (polls > timeout)
        $fatal(1, "firmware: %s not seen in %0d cycles (status %h)", what, timeout, status);
    end
  endtask

  task wait_idle();
    wait_status(StatusIdle, 1, "idle");
  endtask

  task clean();
    write(cbg_regs_pkg::CsrClean, 1);
    repeat (2) @(negedge vif.clk);
    wait_status(StatusCleanBusy, 0, "clean done");
  endtask

  task set_fetch(bit enable, bit stop);
    write(cbg_regs_pkg::CsrGlbCtrl, glb_ctrl(enable, stop));
  endtask

  // Queue table entries
  task write_sq(int unsigned qid, longint unsigned base, int unsigned entries, int unsigned cqid,
                int unsigned prio, bit enabled, bit stopped = 0);
    logic [15:0] addr = cbg_regs_pkg::CsrSqTable + cbg_regs_pkg::QueueStride * qid;
    sq_base[qid] = base;
    sq_entries[qid] = entries;
    sq_cqid[qid] = cqid;
    sq_prio[qid] = prio;
    write(addr, base[31:0]);
    write(addr + 4, base[63:32]);
    write(addr + 8, {8'd0, 8'(cqid), 16'(entries - 1)});
    write(addr + 12, {28'd0, 2'(prio), stopped, enabled});
  endtask

  // Stopping an SQ rewrites its whole entry
  task stop_sq(int unsigned qid);
    write_sq(qid, sq_base[qid], sq_entries[qid], sq_cqid[qid], sq_prio[qid], 1, 1);
  endtask

  task write_cq(int unsigned qid, longint unsigned base, int unsigned entries, int unsigned vector,
                bit irq, int unsigned count, int unsigned time_units, bit enabled);
    logic [15:0] addr = cbg_regs_pkg::CsrCqTable + cbg_regs_pkg::QueueStride * qid;
    write(addr, base[31:0]);
    write(addr + 4, base[63:32]);
    write(addr + 8, {5'd0, 11'(vector), 16'(entries - 1)});
    write_cq_word3(qid, irq, count, time_units, enabled);
  endtask

  // Word 3 alone applies the words 0 to 2 last written for the same CQ
  task write_cq_word3(int unsigned qid, bit irq, int unsigned count, int unsigned time_units,
                      bit enabled);
    logic [15:0] addr = cbg_regs_pkg::CsrCqTable + cbg_regs_pkg::QueueStride * qid;
    write(addr + 12, {8'd0, 8'(time_units), 8'(count), 6'd0, irq, enabled});
  endtask

  // Identification values from the register map
  task check_identity();
    logic [31:0] value;
    read(cbg_regs_pkg::CsrId, value);
    if (value !== 32'h0043_4247) $error("firmware: ID reads %h, expected 00434247", value);
    read(cbg_regs_pkg::CsrVersion, value);
    if (value !== 32'h0001_0000) $error("firmware: VERSION reads %h, expected 00010000", value);
    read(cbg_regs_pkg::CsrBuild, build);
    if (build !== expected_build()) begin
      $error("firmware: BUILD reads %h, expected %h", build, expected_build());
    end
  endtask

  // From the configuration the testbench built
  function logic [31:0] expected_build();
    return {16'(cfg.build_tags), 8'(cfg.build_engines), 7'd0, cfg.sgl};
  endfunction

  function logic [31:0] sgls_value();
    return build[cbg_regs_pkg::BuildSgl] ? cbg_regs_pkg::IdCtrlSglsValue : 32'h0;
  endfunction

  // Admin queue pair from the host's AQA, ASQ and ACQ once CC.EN is set
  task enable_controller();
    logic [31:0] aqa;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned asq;
    longint unsigned acq;
    read(cbg_regs_pkg::CsrAqa, aqa);
    read(cbg_regs_pkg::CsrAsqLo, low);
    read(cbg_regs_pkg::CsrAsqHi, high);
    asq = {high, low};
    read(cbg_regs_pkg::CsrAcqLo, low);
    read(cbg_regs_pkg::CsrAcqHi, high);
    acq = {high, low};
    write_cq(0, acq, aqa[27:16] + 1, 0, 1, 0, 0, 1);
    write_sq(0, asq, aqa[11:0] + 1, 0, 0, 1);
    set_fetch(1, 0);
    write(cbg_regs_pkg::CsrCsts, 32'h1);
    controller_enabled = 1;
  endtask

  // CC.EN cleared: drain what was fetched, then take every queue down
  task disable_controller();
    set_fetch(1, 1);
    wait_idle();
    release_held();
    set_fetch(0, 1);
    foreach (sq_base[qid]) write_sq(qid, 0, 1, 0, 0, 0);
    for (int qid = 0; qid <= 128; qid++) begin
      if (sq_cqid.exists(qid) || qid == 0) write_cq(qid, 0, 1, 0, 0, 0, 0, 0);
    end
    write(cbg_regs_pkg::CsrCsts, 32'h0);
    controller_enabled = 0;
  endtask

  // Mailbox service: CC writes and admin SQEs
  task serve();
    int unsigned epoch = tb_epoch;
    logic [31:0] events;
    forever begin
      @(negedge vif.clk);
      if (epoch != tb_epoch) return;
      if (!mgmt_irq_level()) continue;
      read(cbg_regs_pkg::CsrEvents, events);
      if (epoch != tb_epoch) return;
      for (int i = 0; i < cbg_regs_pkg::EventBits; i++) begin
        if (events[i]) begin
          if (!first_event_cycle.exists(i)) first_event_cycle[i] = tb_cycle;
          events_seen[i]++;
        end
      end
      write(cbg_regs_pkg::CsrEvents, events);
      if (events[cbg_regs_pkg::EvtDramError] || events[cbg_regs_pkg::EvtCqeError] ||
          events[cbg_regs_pkg::EvtFetchError]) begin
        fatal_status();
      end
      if (events[cbg_regs_pkg::EvtCcWritten]) begin
        read(cbg_regs_pkg::CsrCc, cc);
        if (cc[0] && !controller_enabled) enable_controller();
        if (!cc[0] && controller_enabled) disable_controller();
      end
      if (events[cbg_regs_pkg::EvtSqePending]) serve_admin();
    end
  endtask

  // CSTS.CFS is set together with the event, so it must read as set here
  task fatal_status();
    logic [31:0] csts;
    read(cbg_regs_pkg::CsrCsts, csts);
    if (csts[CstsCfs]) cfs_seen++;
    else cfs_missing++;
    if (clear_cfs) write(cbg_regs_pkg::CsrCsts, {31'd0, controller_enabled});
  endtask

  task clear_fatal_status();
    write(cbg_regs_pkg::CsrCsts, {31'd0, controller_enabled});
  endtask

  // Held admin commands leave through the mailbox without a CQE
  task release_held();
    logic [31:0] status;
    while (held_slots.size() > 0) begin
      write(cbg_regs_pkg::CsrCplSlot, held_slots.pop_front());
      write(cbg_regs_pkg::CsrCplDw0, 0);
      write(cbg_regs_pkg::CsrCplStatus, 0);
      write(cbg_regs_pkg::CsrCplDiscard, 1);
      do begin
        read(cbg_regs_pkg::CsrMboxStatus, status);
      end while (status[MboxCplFull]);
      write(cbg_regs_pkg::CsrCplPush, 1);
      released++;
    end
  endtask

  function bit mgmt_irq_level();
    return vif.irq === 1'b1;
  endfunction

  task serve_admin();
    logic [31:0] status;
    forever begin
      cbg_pkg::sqe_t entry;
      logic [31:0] slot;
      logic [31:0] dw0 = 0;
      cbg_pkg::status_t result = cbg_pkg::StsSuccess;
      read(cbg_regs_pkg::CsrMboxStatus, status);
      if (!status[MboxSqePending]) break;
      read(cbg_regs_pkg::CsrSqeSlot, slot);
      for (int word = 0; word < 16; word++) begin
        logic [31:0] value;
        read(cbg_regs_pkg::CsrSqeDword + 4 * word, value);
        entry[word*32+:32] = value;
      end
      write(cbg_regs_pkg::CsrSqePop, 1);
      if (entry.opcode == AdminAsyncEvent) begin
        held_slots.push_back(slot[9:0]);
        admin_handled++;
        continue;
      end
      admin_command(entry, dw0, result);
      write(cbg_regs_pkg::CsrCplSlot, slot);
      write(cbg_regs_pkg::CsrCplDw0, dw0);
      write(cbg_regs_pkg::CsrCplStatus, result);
      write(cbg_regs_pkg::CsrCplDiscard, 0);
      do begin
        read(cbg_regs_pkg::CsrMboxStatus, status);
      end while (status[MboxCplFull]);
      write(cbg_regs_pkg::CsrCplPush, 1);
      admin_handled++;
    end
  endtask

  task admin_command(cbg_pkg::sqe_t entry, output logic [31:0] dw0,
                     output cbg_pkg::status_t result);
    int unsigned qid = entry.cdw10[15:0];
    int unsigned entries = entry.cdw10[31:16] + 1;
    dw0 = 0;
    result = cbg_pkg::StsSuccess;
    case (entry.opcode)
      8'h05: begin
        if (qid == 0 || qid > 128) result = {3'd1, 8'h01};
        else write_cq(qid, entry.prp1, entries, entry.cdw11[31:16], entry.cdw11[1], 0, 0, 1);
      end
      8'h01: begin
        if (qid == 0 || qid > 128) result = {3'd1, 8'h01};
        else write_sq(qid, entry.prp1, entries, entry.cdw11[31:16], entry.cdw11[2:1], 1);
      end
      8'h00: begin
        if (sq_base.exists(qid)) stop_sq(qid);
        wait_sq_drained(qid);
        write_sq(qid, 0, 1, 0, 0, 0);
      end
      8'h04:   write_cq(qid, 0, 1, 0, 0, 0, 0, 0);
      8'h09, 8'h0a: begin
        // No feature of this controller can be saved
        if (entry.opcode == 8'h09 && entry.cdw10[SetFeaturesSave]) result = StsFeatureNotSaveable;
        else if (entry.cdw10[7:0] == 8'h07) dw0 = {16'd127, 16'd127};
        else result = {3'd0, 8'h02};
      end
      AdminIdentify: begin
        if (entry.cdw10[7:0] == CnsController) send_identify_controller(entry, result);
        else result = {3'd0, 8'h02};
      end
      default: result = cbg_pkg::StsInvalidOpcode;
    endcase
  endtask

  // Identify Controller page with SGLS filled in and every other byte 0. The
  // staging line is cleared first, because it still holds whatever was last
  // written or read through it.
  task send_identify_controller(cbg_pkg::sqe_t entry, output cbg_pkg::status_t result);
    int unsigned sgls_line = SglsByte / 64;
    logic [15:0] sgls_addr = 16'(cbg_regs_pkg::CsrLineDword + (SglsByte % 64));
    logic [31:0] status;

    for (int word = 0; word < 16; word++) write(16'(cbg_regs_pkg::CsrLineDword + 4 * word), 0);
    for (int line = 0; line < LinesPerPage; line++) begin
      if (line == sgls_line) write(sgls_addr, sgls_value());
      write(cbg_regs_pkg::CsrLineWrite, line);
      do begin
        read(cbg_regs_pkg::CsrMboxStatus, status);
      end while (status[MboxLineBusy]);
      if (line == sgls_line) write(sgls_addr, 0);
    end

    write64(cbg_regs_pkg::CsrDmaPrp1Lo, entry.prp1);
    write64(cbg_regs_pkg::CsrDmaPrp2Lo, entry.prp2);
    write(cbg_regs_pkg::CsrDmaCtrl, (1 << DmaToHost) | 4096);
    write(cbg_regs_pkg::CsrDmaStart, 1);
    do begin
      read(cbg_regs_pkg::CsrDmaStatus, status);
    end while (status[DmaStatusBusy] || !status[DmaStatusDone]);
    result = status[26:16];
    identify_sent++;
  endtask

  task wait_sq_drained(int unsigned qid);
    logic [31:0] count;
    int unsigned polls = 0;
    forever begin
      write(cbg_regs_pkg::CsrSqCountQid, qid);
      read(cbg_regs_pkg::CsrSqCount, count);
      if (count == 0) break;
      repeat (16) @(negedge vif.clk);
      polls += 20;
      if (polls > timeout) $fatal(1, "firmware: SQ %0d never drained", qid);
    end
  endtask

  // Register field layouts
  function logic [15:0] dom_addr(int unsigned domain, logic [15:0] offset);
    return cbg_regs_pkg::CsrDom + 16'(cbg_regs_pkg::DomStride * domain) + offset;
  endfunction

  function logic [31:0] glb_ctrl(bit enable, bit stop);
    return {
      20'd0, 4'(cfg.mdts_log2), 1'b0, 3'(cfg.arb_burst_log2), 1'b0, cfg.arb_weighted, stop, enable
    };
  endfunction

  function logic [31:0] glb_wrr();
    return {8'd0, 8'(cfg.wrr_low), 8'(cfg.wrr_medium), 8'(cfg.wrr_high)};
  endfunction

  function logic [31:0] slot_pool();
    return {6'd0, 10'(cfg.shared_slots), 6'd0, 10'(cfg.admin_reserve)};
  endfunction

  function logic [31:0] shared_pool();
    return {7'd0, 9'(cfg.shared_bufs), 7'd0, 9'(cfg.shared_tags)};
  endfunction

  function logic [31:0] ns_ctrl(cbg_ns_setup setup);
    return {
      20'd0,
      4'(setup.domain),
      3'd0,
      setup.const_time,
      setup.verify,
      setup.dedup,
      setup.lba_4k,
      setup.enabled
    };
  endfunction

  function logic [31:0] ns_slots(cbg_ns_setup setup);
    return {6'd0, 10'(setup.slot_cap), 6'd0, 10'(setup.slot_floor)};
  endfunction

  function logic [31:0] ns_floors(cbg_ns_setup setup);
    return {7'd0, 9'(setup.buf_floor), 7'd0, 9'(setup.tag_floor)};
  endfunction

  function logic [31:0] ns_weights(cbg_ns_setup setup);
    return {8'd0, 8'(setup.backend_weight), 8'(setup.sha_weight), 8'(setup.dispatch_weight)};
  endfunction

  function logic [31:0] dom_weight(cbg_dom_setup setup);
    return {
      8'(setup.way_mask), 8'(setup.backend_credits), 8'(setup.backend_weight), 8'(setup.sha_weight)
    };
  endfunction

  function logic [31:0] dom_mshr(cbg_dom_setup setup);
    return 32'(setup.mshr_cap);
  endfunction
endclass
