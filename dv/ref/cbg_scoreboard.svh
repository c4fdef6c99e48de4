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
  cbg_sgl_ref sgl_ref;

  // SGL commands: the reference walk's outcome, and for writes what becomes
  // of each chunk (ChunkLands, ChunkMaybe or ChunkNever)
  localparam int unsigned ChunkLands = 0;
  localparam int unsigned ChunkMaybe = 1;
  localparam int unsigned ChunkNever = 2;
  cbg_sgl_expect sgl_expects[int unsigned];
  int unsigned chunk_fate[int unsigned][$];
  int unsigned sgl_commands;
  int unsigned sgl_partial;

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
    if (cmd.psdt == 2'd3 || (cmd.psdt != 0 && !cfg.sgl) || cmd.fuse != 0)
      return cbg_pkg::StsInvalidField;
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
    if (cmd.moves_data() && !cmd.is_sgl() && cmd.prp1 % 4 != 0) return cbg_pkg::StsInvalidPrpOffset;
    if (cmd.is_sgl()) begin
      return cbg_sgl_ref::sgl1_status(cmd.sgl1, host.transfer_bytes(cmd),
                                      cmd.opcode != cbg_pkg::OpcRead);
    end
    return cbg_pkg::StsSuccess;
  endfunction

  function bit hits_host_error(cbg_host_cmd cmd);
    foreach (cmd.pages[i]) if (host.hits_error_page(cmd.pages[i])) return 1;
    foreach (cmd.blocks[i]) begin
      if (host.axi != null && host.axi.hits_error(
              cmd.blocks[i].addr, int'((cmd.blocks[i].addr % 64 + cmd.blocks[i].length - 1) / 64)
          ))
        return 1;
    end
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
    if (cmd.is_sgl()) predict_sgl(cmd);
    if (hits_host_error(cmd)) begin
      cmd.expected.delete();
      cmd.expected.push_back(cbg_pkg::StsDataTransferError);
      chunk_fate.delete(cmd.serial);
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

  // Statuses from the reference walk, and the fate of each chunk of a write
  function void predict_sgl(cbg_host_cmd cmd);
    longint unsigned xfer = host.transfer_bytes(cmd);
    longint unsigned first = host.first_task_bytes(cmd);
    bit no_bucket = cmd.opcode != cbg_pkg::OpcRead;
    cbg_sgl_expect result = sgl_ref.predict(cmd.sgl1, xfer, first, no_bucket);
    sgl_commands++;
    sgl_expects[cmd.serial] = result;
    cmd.expected.delete();
    if (cmd.list_rewritten) begin
      cmd.expected = '{
          cbg_pkg::StsSuccess,
          cbg_pkg::StsDataTransferError,
          cbg_pkg::StsInvalidSglSegment,
          cbg_pkg::StsInvalidSglCount,
          cbg_pkg::StsDataSglLength,
          cbg_pkg::StsSglTypeInvalid,
          cbg_pkg::StsSglGranularity
      };
      if (cmd.is_write()) begin
        chunk_fate[cmd.serial] = {};
        for (int unsigned i = 0; i < result.tasks; i++)
        chunk_fate[cmd.serial].push_back(ChunkMaybe);
      end
      return;
    end
    if (result.fetch_status == cbg_pkg::StsSuccess && result.fault_index == 0)
      check_layout(cmd, result);
    if (result.creation_status != cbg_pkg::StsSuccess)
      cmd.expected.push_back(result.creation_status);
    foreach (result.task_status[i]) begin
      bit known = 0;
      foreach (cmd.expected[j]) if (cmd.expected[j] == result.task_status[i]) known = 1;
      if (result.task_status[i] != cbg_pkg::StsSuccess && !known)
        cmd.expected.push_back(result.task_status[i]);
    end
    if (cmd.expected.size() == 0) begin
      cmd.expected.push_back(cbg_pkg::StsSuccess);
    end else begin
      string outcome = "";
      foreach (result.task_status[i])
      outcome = {
        outcome, $sformatf(" %03h%s", result.task_status[i], result.task_open[i] ? "?" : "")
      };
      $display(
          "scoreboard: %s expects status %03h, %0d of %0d tasks created (creation %03h), fault %03h at byte %0d, tasks:%s",
          cmd.describe(), cmd.expected[0], result.tasks_created, result.tasks,
          result.creation_status, result.fault_status, result.fault_bytes, outcome);
      sgl_partial++;
    end
    if (!cmd.is_write()) return;
    chunk_fate[cmd.serial] = {};
    for (int unsigned i = 0; i < result.tasks; i++) begin
      if (i >= result.tasks_created || result.task_status[i] != cbg_pkg::StsSuccess)
        chunk_fate[cmd.serial].push_back(ChunkNever);
      else if (result.task_open[i]) chunk_fate[cmd.serial].push_back(ChunkMaybe);
      else chunk_fate[cmd.serial].push_back(ChunkLands);
    end
  endfunction

  // A valid list must describe the layout the host model wrote the data in
  function void check_layout(cbg_host_cmd cmd, cbg_sgl_expect result);
    bit same = result.extents.size() == cmd.extents.size();
    foreach (result.extents[i]) begin
      if (same && (result.extents[i].length != cmd.extents[i].length ||
                   result.extents[i].bucket != cmd.extents[i].bucket ||
                   (!result.extents[i].bucket && result.extents[i].addr != cmd.extents[i].addr)))
        same = 0;
    end
    if (!same)
      fail($sformatf(
           "%s: the reference walk finds %0d pieces, the host wrote %0d",
           cmd.describe(),
           result.extents.size(),
           cmd.extents.size()
           ));
  endfunction

  function void abandoned(cbg_host_cmd cmd);
    chunk_fate.delete(cmd.serial);
    sgl_expects.delete(cmd.serial);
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
    if (sgl_expects.exists(cmd.serial) && cmd.expected[0] != cbg_pkg::StsSuccess)
      $display("scoreboard: %s ended with status %03h", cmd.describe(), cmd.status);
    if (!allowed) begin
      fail($sformatf("%s: status %03h, expected %03h", cmd.describe(), cmd.status, cmd.expected[0]
           ));
    end

    if (open_writes.exists(cmd.serial)) begin
      bit found = 0;
      cbg_ref_write records[$] = open_writes[cmd.serial];
      bit fated = chunk_fate.exists(
          cmd.serial
      ) && allowed && !capacity_may_run_out && !(flash != null && flash.media_error_percent > 0);
      foreach (records[i]) begin
        cbg_ref_write record = records[i];
        bit maybe = cmd.status != cbg_pkg::StsSuccess;
        if (fated && i < chunk_fate[cmd.serial].size()) begin
          if (chunk_fate[cmd.serial][i] == ChunkNever) begin
            store.drop_write(record);
            continue;
          end
          maybe = chunk_fate[cmd.serial][i] == ChunkMaybe;
        end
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
    chunk_fate.delete(cmd.serial);
    sgl_expects.delete(cmd.serial);

    if (cmd.is_read()) begin
      if (cmd.status == cbg_pkg::StsUnrecoveredRead) begin
        bit found = 0;
        for (int i = 0; i < chunks_touched(cmd); i++) begin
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
        if (!cmd.list_rewritten) check_read(cmd);
        for (int i = 0; i < chunks_touched(cmd); i++) begin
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

  function int unsigned chunks_touched(cbg_host_cmd cmd);
    if (cmd.lba_bytes == 4096) return cmd.nlb + 1;
    return int'((cmd.slba + cmd.nlb) / 8 - cmd.slba / 8) + 1;
  endfunction

  // Each chunk's sectors in the read must all come from one candidate
  // content. Bytes that went to a Bit Bucket are not compared.
  function void check_read(cbg_host_cmd cmd);
    int unsigned lines_per_lba = cmd.lba_bytes / 64;
    reads_checked++;
    for (int i = 0; i < chunks_touched(cmd); i++) begin
      content_t options[$];
      bit matched = 0;
      longint unsigned chunk = first_chunk(cmd) + i;
      longint unsigned first_lba = cmd.lba_bytes == 4096 ? cmd.slba + i : chunk * 8;
      longint unsigned last_lba = cmd.lba_bytes == 4096 ? cmd.slba + i : chunk * 8 + 7;
      cbg_pkg::line_t seen[$];
      logic [63:0] masks[$];
      int unsigned lines[$];
      if (first_lba < cmd.slba) first_lba = cmd.slba;
      if (last_lba > cmd.slba + cmd.nlb) last_lba = cmd.slba + cmd.nlb;
      for (longint unsigned lba = first_lba; lba <= last_lba; lba++) begin
        for (int line = 0; line < lines_per_lba; line++) begin
          logic [63:0] mask;
          longint unsigned position = (lba - cmd.slba) * cmd.lba_bytes + 64 * line;
          seen.push_back(host.get_transfer(cmd, position, 64, mask));
          masks.push_back(mask);
          lines.push_back(cmd.lba_bytes == 4096 ? line : int'(lba % 8) * 8 + line);
        end
      end
      store.candidates(cmd.nsid - 1, chunk, cmd.submit_cycle, cmd.complete_cycle, options);
      // An L2P line whose write-back DRAM refused may hold any older entry,
      // down to the unmapped one it started with
      if (dram != null && dram.write_lost(cfg.ns[cmd.nsid-1].l2p_base + 8 * chunk)) begin
        store.history_contents(cmd.nsid - 1, chunk, options);
        options.push_back('0);
      end
      foreach (options[j]) begin
        if (!matched) begin
          matched = 1;
          foreach (seen[k]) begin
            if (!same_bytes(seen[k], content_line(options[j], lines[k]), masks[k])) begin
              matched = 0;
              break;
            end
          end
        end
      end
      chunks_checked++;
      if (options.size() > 1) overlapped_chunks++;
      if (!matched) begin
        string names = "";
        foreach (options[j]) names = {names, " ", content_name(options[j])};
        fail($sformatf(
             "%s: chunk %0d data %h... hits none of%s", cmd.describe(), i, seen[0][63:0], names));
      end
    end
  endfunction

  function bit same_bytes(cbg_pkg::line_t seen, cbg_pkg::line_t expected, logic [63:0] mask);
    for (int b = 0; b < 64; b++) begin
      if (mask[b] && seen[b*8+:8] != expected[b*8+:8]) return 0;
    end
    return 1;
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
    if (sgl_commands > 0)
      $display(
          "scoreboard: %0d SGL commands, %0d of them expected to end with a list error",
          sgl_commands,
          sgl_partial
      );
  endfunction
endclass
