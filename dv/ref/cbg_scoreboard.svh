// Command-level predictions: status of every CQE and data of every read

typedef class cbg_image_checker;

class cbg_durable_write;
  int unsigned ns;
  longint unsigned chunk;
  cbg_ref_write write;
  string what;
endclass

class cbg_scoreboard;
  localparam cbg_pkg::status_t StsNamespaceNotReady = {3'd0, 8'h82};
  cbg_tb_config cfg;
  cbg_ref_store store;
  cbg_host_nvme host;
  cbg_flash_model flash;
  cbg_dram_model dram;
  cbg_image_checker image;

  cbg_host_cmd open_cmds[int unsigned];
  cbg_ref_write open_writes[int unsigned][$];
  bit capacity_may_run_out;

  // Set by tests that send invalid commands on purpose
  bit invalid_allowed;

  // Status a test gives for a command whose fault the scoreboard cannot see
  cbg_pkg::status_t forced[int unsigned];

  // Chunks that a Dataset Management or Write Zeroes command makes zero
  longint unsigned zeroed[int unsigned][$];

  // Durability: every FUA write, and every write completed before a Flush,
  // has its L2P entry in DRAM at that completion
  bit check_durability;
  cbg_durable_write durable_writes[$];
  int unsigned fua_completed;
  int unsigned flush_completed;
  int unsigned submitted_count;
  int unsigned completed_count;
  int unsigned reads_checked;
  int unsigned chunks_checked;
  int unsigned overlapped_chunks;
  int unsigned errors;
  int unsigned status_seen[cbg_pkg::status_t];

  function new(cbg_tb_config cfg, cbg_ref_store store);
    this.cfg   = cfg;
    this.store = store;
  endfunction

  function void fail(string message);
    errors++;
    $error("scoreboard: %s", message);
  endfunction

  // Status of the command's own checks, or success
  function cbg_pkg::status_t check_status(cbg_host_cmd cmd);
    cbg_ns_setup ns;
    longint unsigned max_bytes;
    if (!(cmd.opcode inside {cbg_pkg::OpcFlush, cbg_pkg::OpcWrite, cbg_pkg::OpcRead,
                             cbg_pkg::OpcWriteZeroes, cbg_pkg::OpcDsm})) begin
      return cbg_pkg::StsInvalidOpcode;
    end
    if (cmd.psdt != 0 || cmd.fuse != 0) return cbg_pkg::StsInvalidField;
    if (cmd.nsid == 0 || cmd.nsid > 32 || !cfg.ns[cmd.nsid-1].enabled)
      return cbg_pkg::StsInvalidNamespace;
    ns = cfg.ns[cmd.nsid-1];
    if (ns.slot_floor == 0 && ns.slot_cap == 0) return StsNamespaceNotReady;
    if (cmd.opcode inside {cbg_pkg::OpcWrite, cbg_pkg::OpcRead, cbg_pkg::OpcWriteZeroes}) begin
      if (cmd.slba + cmd.nlb + 1 > ns.size_lbas) return cbg_pkg::StsLbaOutOfRange;
    end
    max_bytes = 64'd4096 << cfg.mdts_log2;
    if (cmd.moves_data() && cfg.mdts_log2 != 0 && cmd.bytes > max_bytes)
      return cbg_pkg::StsInvalidField;
    if (cmd.moves_data() && cmd.prp1 % 4 != 0) return cbg_pkg::StsInvalidPrpOffset;
    return cbg_pkg::StsSuccess;
  endfunction

  function bit hits_host_error(cbg_host_cmd cmd);
    foreach (cmd.pages[i]) if (host.hits_error_page(cmd.pages[i])) return 1;
    foreach (cmd.list_pages[i]) if (host.hits_error_page(cmd.list_pages[i])) return 1;
    return 0;
  endfunction

  function longint unsigned first_chunk(cbg_host_cmd cmd);
    return cfg.ns[cmd.nsid-1].lba_4k ? cmd.slba : cmd.slba / 8;
  endfunction

  function void submitted(cbg_host_cmd cmd);
    cbg_pkg::status_t own;
    submitted_count++;
    open_cmds[cmd.serial] = cmd;
    if (cmd.admin) return;
    own = forced.exists(cmd.serial) ? forced[cmd.serial] : check_status(cmd);
    cmd.expected.delete();
    cmd.expected.push_back(own);
    if (own != cbg_pkg::StsSuccess) begin
      if (!invalid_allowed)
        fail($sformatf("%s fails its own checks (status %03h)", cmd.describe(), own));
      return;
    end
    if (hits_host_error(cmd)) begin
      cmd.expected.delete();
      cmd.expected.push_back(cbg_pkg::StsDataTransferError);
    end
    if (cmd.is_write()) begin
      if (capacity_may_run_out) cmd.expected.push_back(cbg_pkg::StsCapacityExceeded);
      if (flash != null && flash.media_error_percent > 0)
        cmd.expected.push_back(cbg_pkg::StsWriteFault);
      foreach (cmd.content[i]) begin
        open_writes[cmd.serial].push_back(
            store.write_submitted(cmd.nsid - 1, first_chunk(cmd) + i, cmd.content[i], cmd.serial));
      end
    end
    if (zeroed.exists(cmd.serial)) begin
      foreach (zeroed[cmd.serial][i]) begin
        open_writes[cmd.serial].push_back(store.write_submitted(
                                          cmd.nsid - 1, zeroed[cmd.serial][i], '0, cmd.serial));
      end
    end
    if (cmd.is_read() && flash != null && flash.media_error_percent > 0) begin
      cmd.expected.push_back(cbg_pkg::StsUnrecoveredRead);
    end
  endfunction

  function void abandoned(cbg_host_cmd cmd);
    open_cmds.delete(cmd.serial);
    open_writes.delete(cmd.serial);
    store.forget(cmd.serial);
  endfunction

  // Three failed attempts on this data, not yet given to a command. The
  // retries may go to other blocks, so attempts are matched by their data.
  function bit claim_fault(int unsigned op, content_t content);
    cbg_pkg::line_t first = content_line(content, 0);
    int unsigned hits[$];
    if (flash == null) return 0;
    foreach (flash.faults[i]) begin
      cbg_flash_fault fault = flash.faults[i];
      if (!fault.corrupt && !fault.claimed && fault.op == op && fault.first_line == first) begin
        hits.push_back(i);
      end
    end
    if (hits.size() < 3) return 0;
    for (int i = 0; i < 3; i++) flash.faults[hits[i]].claimed = 1;
    return 1;
  endfunction

  // Attempts that a retry recovered are settled when their command succeeds
  function void settle_faults(int unsigned op, content_t content);
    cbg_pkg::line_t first = content_line(content, 0);
    if (flash == null) return;
    foreach (flash.faults[i]) begin
      if (!flash.faults[i].claimed && flash.faults[i].op == op && flash.faults[i].first_line == first) begin
        flash.faults[i].claimed = 1;
      end
    end
  endfunction

  function void dump_faults(int unsigned op);
    if (flash == null) return;
    foreach (flash.faults[i]) begin
      if (flash.faults[i].op == op) begin
        $display("scoreboard: fault op %0d block %0d attempt %0d claimed %0d data %h", op,
                 flash.faults[i].block, flash.faults[i].attempt, flash.faults[i].claimed,
                 flash.faults[i].first_line[63:0]);
      end
    end
  endfunction

  function void completed(cbg_host_cmd cmd);
    bit allowed = 0;
    completed_count++;
    open_cmds.delete(cmd.serial);
    if (cmd.admin) return;
    if (!status_seen.exists(cmd.status)) status_seen[cmd.status] = 0;
    status_seen[cmd.status]++;
    foreach (cmd.expected[i]) if (cmd.expected[i] == cmd.status) allowed = 1;

    // Internal Error only for a command in flight while DRAM answered with
    // an error, and only if it passed its own checks
    if (cmd.status == cbg_pkg::StsInternalError && cmd.expected[0] != StsNamespaceNotReady &&
        dram != null && dram.error_between(
            cmd.submit_cycle, cmd.complete_cycle
        ) && !(cmd.expected.size() == 1 && cmd.expected[0] inside {
               cbg_pkg::StsInvalidOpcode, cbg_pkg::StsInvalidField, cbg_pkg::StsInvalidNamespace,
                   cbg_pkg::StsLbaOutOfRange, cbg_pkg::StsInvalidPrpOffset})) begin
      allowed = 1;
    end
    if (!allowed) begin
      fail($sformatf("%s: status %03h, expected %03h", cmd.describe(), cmd.status, cmd.expected[0]
           ));
    end

    if (open_writes.exists(cmd.serial)) begin
      bit found = 0;
      cbg_ref_write records[$] = open_writes[cmd.serial];
      foreach (records[i]) begin
        cbg_ref_write record = records[i];
        bit maybe = cmd.status != cbg_pkg::StsSuccess;
        if (cmd.status == cbg_pkg::StsWriteFault) begin
          maybe = 0;
          if (claim_fault(cbg_pkg::FlashWrite, record.content)) begin
            found = 1;
            maybe = 1;
          end
        end
        if (cmd.status == cbg_pkg::StsSuccess) settle_faults(cbg_pkg::FlashWrite, record.content);
        store.write_completed(record, maybe);
      end
      if (cmd.status == cbg_pkg::StsWriteFault && !found) begin
        dump_faults(cbg_pkg::FlashWrite);
        fail($sformatf("%s: Write Fault with no write that failed three times", cmd.describe()));
      end
      open_writes.delete(cmd.serial);
    end

    if (cmd.is_read()) begin
      if (cmd.status == cbg_pkg::StsUnrecoveredRead) begin
        bit found = 0;
        for (int i = 0; i < cmd.chunks(); i++) begin
          content_t options[$];
          store.candidates(cmd.nsid - 1, first_chunk(cmd) + i, cmd.submit_cycle, cmd.complete_cycle,
                           options);
          foreach (options[j]) if (!found && claim_fault(cbg_pkg::FlashRead, options[j])) found = 1;
        end
        if (!found) dump_faults(cbg_pkg::FlashRead);
        if (!found)
          fail($sformatf(
               "%s: Unrecovered Read Error with no read that failed three times", cmd.describe()));
      end else if (cmd.status == cbg_pkg::StsSuccess) begin
        check_read(cmd);
        for (int i = 0; i < cmd.chunks(); i++) begin
          content_t options[$];
          store.candidates(cmd.nsid - 1, first_chunk(cmd) + i, cmd.submit_cycle, cmd.complete_cycle,
                           options);
          foreach (options[j]) settle_faults(cbg_pkg::FlashRead, options[j]);
        end
      end
    end
    if (check_durability && cmd.status == cbg_pkg::StsSuccess) check_durable(cmd);
    store.prune(oldest_open_read());
  endfunction

  // FUA write: its own chunks. Flush: every write completed before it was
  // submitted, in every namespace.
  function void check_durable(cbg_host_cmd cmd);
    if (cmd.is_write() && cmd.fua) begin
      fua_completed++;
      for (int i = 0; i < cmd.content.size(); i++) begin
        longint unsigned chunk = first_chunk(cmd) + i;
        cbg_ref_write records[$] = store.history[store.key(cmd.nsid-1, chunk)];
        foreach (records[j]) begin
          if (records[j].serial == cmd.serial) begin
            add_durable(cmd.nsid - 1, chunk, records[j], $sformatf("FUA %s", cmd.describe()));
          end
        end
      end
    end
    if (cmd.opcode == cbg_pkg::OpcFlush) begin
      flush_completed++;
      foreach (store.history[k]) begin
        cbg_ref_write records[$] = store.history[k];
        foreach (records[j]) begin
          if (records[j].done && !records[j].maybe && records[j].complete < cmd.submit_cycle &&
              !records[j].durable) begin
            add_durable(int'(k >> 48), k & 48'hffff_ffff_ffff, records[j], $sformatf(
                        "Flush %s", cmd.describe()));
          end
        end
      end
    end
  endfunction

  function void add_durable(int unsigned ns, longint unsigned chunk, cbg_ref_write write,
                            string what);
    cbg_durable_write entry = new();
    entry.ns = ns;
    entry.chunk = chunk;
    entry.write = write;
    entry.what = what;
    durable_writes.push_back(entry);
    write.durable = 1;
    image.check_durable(ns, chunk, write, what);
  endfunction

  function longint unsigned oldest_open_read();
    longint unsigned oldest = tb_cycle;
    foreach (open_cmds[serial]) begin
      if (open_cmds[serial].is_read() && open_cmds[serial].submit_cycle < oldest) begin
        oldest = open_cmds[serial].submit_cycle;
      end
    end
    return oldest;
  endfunction

  function void check_read(cbg_host_cmd cmd);
    reads_checked++;
    for (int i = 0; i < cmd.chunks(); i++) begin
      content_t options[$];
      bit matched = 0;
      cbg_pkg::line_t seen_first = host.read_chunk_line(cmd, i, 0);
      store.candidates(cmd.nsid - 1, first_chunk(cmd) + i, cmd.submit_cycle, cmd.complete_cycle,
                       options);
      // An L2P line whose write-back DRAM refused may hold any older entry,
      // down to the unmapped one it started with
      if (dram != null && dram.write_lost(cfg.ns[cmd.nsid-1].l2p_base + 8 * (first_chunk(cmd) + i))) begin
        store.history_contents(cmd.nsid - 1, first_chunk(cmd) + i, options);
        options.push_back('0);
      end
      foreach (options[j]) begin
        if (!matched && content_line(options[j], 0) == seen_first) begin
          matched = 1;
          for (int line = 1; line < 64; line++) begin
            if (host.read_chunk_line(cmd, i, line) != content_line(options[j], line)) matched = 0;
          end
        end
      end
      chunks_checked++;
      if (options.size() > 1) overlapped_chunks++;
      if (!matched) begin
        string names = "";
        foreach (options[j]) names = {names, " ", content_name(options[j])};
        fail($sformatf(
             "%s: chunk %0d data %h... hits none of%s", cmd.describe(), i, seen_first[63:0], names
             ));
      end
    end
  endfunction

  // Every fault that had to reach the host did
  function void check_faults_claimed();
    int unsigned open_faults[string];
    if (flash == null) return;
    foreach (flash.faults[i]) begin
      if (!flash.faults[i].claimed && !flash.faults[i].corrupt) begin
        string name = $sformatf(
            "op %0d data %h", flash.faults[i].op, flash.faults[i].first_line[63:0]
        );
        open_faults[name]++;
      end
    end
    foreach (open_faults[name]) begin
      if (open_faults[name] >= 3)
        fail($sformatf("%s failed three times but no command reported it", name));
    end
  endfunction

  function void report();
    foreach (status_seen[status])
    $display("scoreboard: status %03h seen %0d times", status, status_seen[status]);
    $display("scoreboard: %0d submitted, %0d completed, %0d reads (%0d chunks) checked, %0d errors",
             submitted_count, completed_count, reads_checked, chunks_checked, errors);
  endfunction
endclass
