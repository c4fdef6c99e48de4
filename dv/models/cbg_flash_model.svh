// Flash back end: command and completion queues, data streams and a block store

class cbg_flash_cmd;
  int unsigned tag;
  int unsigned op;
  bit fua;
  int unsigned domain;
  longint unsigned block;
  longint unsigned due;
  bit fail;
  bit corrupt;
  bit data_in;
  cbg_pkg::line_t data[$];
endclass

// One injected fault, reported to the scoreboard. final_error is set on the
// third failed attempt, which the design must turn into an error completion.
class cbg_flash_fault;
  int unsigned op;
  longint unsigned block;
  int unsigned attempt;
  bit final_error;
  bit corrupt;
  cbg_pkg::line_t first_line;
  bit claimed;
endclass

class cbg_flash_model;
  virtual cbg_flash_if vif;
  cbg_rng rng;

  // Knobs
  int unsigned latency_min = 50;
  int unsigned latency_max = 400;
  int unsigned cmd_ready_percent = 90;
  int unsigned wr_ready_percent = 90;
  int unsigned cpl_hold_percent = 0;
  int unsigned media_error_percent = 0;
  int unsigned corrupt_percent = 0;
  int unsigned attempts_weight[3] = '{50, 30, 20};

  cbg_pkg::line_t store[longint unsigned];
  bit written[longint unsigned];
  int unsigned failures_left[string];
  int unsigned attempts_seen[string];
  bit recovering[string];
  cbg_flash_fault faults[$];

  bit in_reset = 1;
  cbg_flash_cmd active[int unsigned];
  cbg_flash_cmd accepted[$];
  int unsigned write_tags[$];
  int unsigned burst_tags[$];
  cbg_pkg::line_t burst_data[int unsigned][$];
  cbg_flash_cmd completions[$];
  cbg_pkg::line_t read_beats[$];
  int unsigned read_beat_tags[$];
  cbg_flash_cmd read_owner[$];
  bit cmd_hold;
  bit cpl_hold;
  bit rd_hold;
  int unsigned commands;
  int unsigned writes;
  int unsigned reads;
  int unsigned flushes;

  function new(virtual cbg_flash_if vif, cbg_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void full_rate();
    latency_min = 1;
    latency_max = 1;
    cmd_ready_percent = 100;
    wr_ready_percent = 100;
  endfunction

  // Commands in flight are lost; the store keeps what completed
  function void reset();
    active.delete();
    accepted.delete();
    write_tags.delete();
    burst_tags.delete();
    burst_data.delete();
    completions.delete();
    read_beats.delete();
    read_beat_tags.delete();
    read_owner.delete();
    cmd_hold = 0;
    cpl_hold = 0;
    rd_hold = 0;
    vif.cmd_ready = 0;
    vif.cpl_valid = 0;
    vif.cpl_tag = '0;
    vif.cpl_status = '0;
    vif.wr_tready = 0;
    vif.rd_tvalid = 0;
    vif.rd_tdata = '0;
    vif.rd_tlast = 0;
    vif.rd_tid = '0;
  endfunction

  function cbg_pkg::line_t read_block_line(longint unsigned block, int unsigned line);
    longint unsigned key = block * 64 + line;
    return store.exists(key) ? store[key] : '0;
  endfunction

  function void write_block_line(longint unsigned block, int unsigned line, cbg_pkg::line_t data);
    store[block*64+line] = data;
    written[block] = 1;
  endfunction

  // Attempts of one operation on one block fail in a row: 1 or 2 failures are
  // recovered by the retries, 3 must reach the host
  function bit inject(cbg_flash_cmd command);
    string key = $sformatf("%0d/%0d", command.op, command.block);
    cbg_flash_fault fault;

    // The retry after a recovered run succeeds, so that a new run never
    // starts on a retry and its attempts keep counting the command's own
    if (recovering.exists(key)) begin
      recovering.delete(key);
      return 0;
    end
    if (!failures_left.exists(key) && rng.chance(media_error_percent)) begin
      int unsigned total = attempts_weight[0] + attempts_weight[1] + attempts_weight[2];
      int unsigned draw = rng.range(0, total - 1);
      failures_left[key] = draw < attempts_weight[0] ? 1 :
          draw < attempts_weight[0] + attempts_weight[1] ? 2 : 3;
      attempts_seen[key] = 0;
    end
    if (!failures_left.exists(key)) return 0;
    fault = new();
    fault.op = command.op;
    fault.block = command.block;
    fault.attempt = ++attempts_seen[key];
    fault.final_error = fault.attempt == 3;
    fault.first_line = (command.op == cbg_pkg::FlashWrite) ? command.data[0] :
        read_block_line(command.block, 0);
    faults.push_back(fault);
    if (fault.attempt == failures_left[key]) begin
      if (fault.attempt < 3) recovering[key] = 1;
      failures_left.delete(key);
      attempts_seen.delete(key);
    end
    return 1;
  endfunction

  function void drive();
    vif.cmd_ready = !in_reset && rng.chance(cmd_ready_percent);
    vif.wr_tready = !in_reset && rng.chance(wr_ready_percent);
    if (!cpl_hold) begin
      vif.cpl_valid = 0;
      if (!in_reset && completions.size() > 0 && !rng.chance(cpl_hold_percent)) begin
        vif.cpl_valid = 1;
        vif.cpl_tag = completions[0].tag[7:0];
        vif.cpl_status = completions[0].fail ? 2'd1 : 2'd0;
      end
    end
    if (!rd_hold) begin
      vif.rd_tvalid = 0;
      if (!in_reset && read_beats.size() > 0) begin
        vif.rd_tvalid = 1;
        vif.rd_tdata = read_beats[0];
        vif.rd_tid = read_beat_tags[0][7:0];
        vif.rd_tlast = read_beats.size() % 64 == 1;
      end
    end
  endfunction

  function void sample ();
    cmd_hold = 0;
    cpl_hold = 0;
    rd_hold  = 0;
    if (in_reset) return;
    cpl_hold = vif.cpl_valid && !vif.cpl_ready;
    rd_hold  = vif.rd_tvalid && !vif.rd_tready;

    // Commands
    if (vif.cmd_valid && vif.cmd_ready) begin
      cbg_flash_cmd command = new();
      command.tag = vif.cmd_tag;
      command.op = vif.cmd_op;
      command.fua = vif.cmd_fua;
      command.domain = vif.cmd_domain;
      command.block = vif.cmd_block;
      command.due = tb_cycle + rng.range(latency_min, latency_max);
      if (active.exists(command.tag))
        $error("flash: tag %0d reused before its completion", command.tag);
      if (command.op > 2) $error("flash: opcode %0d", command.op);
      active[command.tag] = command;
      accepted.push_back(command);
      if (command.op == cbg_pkg::FlashWrite) write_tags.push_back(command.tag);
      commands++;
    end

    // Write data, in the order of write commands
    if (vif.wr_tvalid && vif.wr_tready) begin
      int unsigned tid = vif.wr_tid;
      if (!burst_data.exists(tid) || burst_data[tid].size() == 0) burst_tags.push_back(tid);
      burst_data[tid].push_back(vif.wr_tdata);
      if (vif.wr_tlast != (burst_data[tid].size() == 64)) begin
        $error("flash: write data tag %0d TLAST on beat %0d", tid, burst_data[tid].size());
      end
      if (burst_data[tid].size() > 64) $error("flash: write data tag %0d over 64 beats", tid);
    end
    while (write_tags.size() > 0 && burst_tags.size() > 0) begin
      int unsigned tag = write_tags[0];
      if (burst_tags[0] != tag) begin
        $error("flash: write data for tag %0d, next write command is tag %0d", burst_tags[0], tag);
      end
      if (burst_data[burst_tags[0]].size() < 64) break;
      void'(write_tags.pop_front());
      void'(burst_tags.pop_front());
      if (active.exists(tag)) begin
        active[tag].data = burst_data[tag];
        active[tag].data_in = 1;
      end
      burst_data.delete(tag);
    end

    // Read data stream
    if (vif.rd_tvalid && vif.rd_tready) begin
      void'(read_beats.pop_front());
      void'(read_beat_tags.pop_front());
      if (read_beats.size() % 64 == 0) begin
        completions.push_back(read_owner.pop_front());
      end
    end

    // Completions
    if (vif.cpl_valid && vif.cpl_ready) begin
      cbg_flash_cmd done = completions.pop_front();
      active.delete(done.tag);
    end

    execute();
  endfunction

  // A flush waits for every write accepted before it
  function void execute();
    int unsigned corrupt_line;
    int unsigned corrupt_bit;
    for (int i = 0; i < accepted.size(); i++) begin
      cbg_flash_cmd command = accepted[i];
      bit older_write = 0;
      if (command.due > tb_cycle) continue;
      if (command.op == cbg_pkg::FlashWrite && !command.data_in) continue;
      if (command.op == cbg_pkg::FlashFlush) begin
        for (int j = 0; j < i; j++) if (accepted[j].op == cbg_pkg::FlashWrite) older_write = 1;
        if (older_write) continue;
      end
      accepted.delete(i);
      i--;
      case (command.op)
        cbg_pkg::FlashWrite: begin
          writes++;
          command.fail = inject(command);
          if (!command.fail) begin
            foreach (command.data[line]) write_block_line(command.block, line, command.data[line]);
          end
          completions.push_back(command);
        end
        cbg_pkg::FlashRead: begin
          reads++;
          command.fail = inject(command);
          command.corrupt = !command.fail && rng.chance(corrupt_percent);
          if (command.corrupt) begin
            cbg_flash_fault fault = new();
            fault.op = command.op;
            fault.block = command.block;
            fault.corrupt = 1;
            fault.first_line = read_block_line(command.block, 0);
            faults.push_back(fault);
          end
          corrupt_line = rng.range(0, 63);
          corrupt_bit  = rng.range(0, 511);
          for (int line = 0; line < 64; line++) begin
            cbg_pkg::line_t data = read_block_line(command.block, line);
            if (command.fail) data = ~data;
            if (command.corrupt && line == corrupt_line) data[corrupt_bit] ^= 1'b1;
            read_beats.push_back(data);
            read_beat_tags.push_back(command.tag);
          end
          read_owner.push_back(command);
        end
        default: begin
          flushes++;
          completions.push_back(command);
        end
      endcase
    end
  endfunction

  function int unsigned outstanding();
    return active.size();
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      drive();
      #1;
      sample ();
    end
  endtask
endclass
