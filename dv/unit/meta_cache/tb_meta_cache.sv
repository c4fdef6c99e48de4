// Unit testbench of the metadata cache against a flat memory and a DRAM model
module tb_meta_cache;

  import cbg_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgLayout;
  localparam int Ways = Cfg.CacheWays;
  localparam int Sets = Cfg.CacheBytes / LineBytes / Ways;
  localparam int Clients = McNumClients;
  localparam int WatchdogCycles = 400_000;
  localparam int StallCycles = 20_000;

  logic clk;
  logic rst_n;

  glb_cfg_t glb_cfg;
  dom_cfg_t dom_cfg[Cfg.NumDomains];
  logic req_valid[Clients];
  logic req_ready[Clients];
  mc_req_t req[Clients];
  logic rsp_valid[Clients];
  logic rsp_ready[Clients];
  mc_rsp_t rsp[Clients];
  logic clean_req;
  logic clean_busy;
  logic dram_ar_valid;
  logic dram_ar_ready;
  daxi_ar_t dram_ar;
  logic dram_r_valid;
  logic dram_r_ready;
  daxi_r_t dram_r;
  logic dram_aw_valid;
  logic dram_aw_ready;
  daxi_aw_t dram_aw;
  logic dram_w_valid;
  logic dram_w_ready;
  daxi_w_t dram_w;
  logic dram_b_valid;
  logic dram_b_ready;
  daxi_b_t dram_b;
  logic idle;
  event_t events;

  cbg_meta_cache #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .dom_cfg(dom_cfg),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp(rsp),
      .clean_req(clean_req),
      .clean_busy(clean_busy),
      .dram_ar_valid(dram_ar_valid),
      .dram_ar_ready(dram_ar_ready),
      .dram_ar(dram_ar),
      .dram_r_valid(dram_r_valid),
      .dram_r_ready(dram_r_ready),
      .dram_r(dram_r),
      .dram_aw_valid(dram_aw_valid),
      .dram_aw_ready(dram_aw_ready),
      .dram_aw(dram_aw),
      .dram_w_valid(dram_w_valid),
      .dram_w_ready(dram_w_ready),
      .dram_w(dram_w),
      .dram_b_valid(dram_b_valid),
      .dram_b_ready(dram_b_ready),
      .dram_b(dram_b),
      .idle(idle),
      .events(events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  string test;
  int seed;
  int latency;
  int ready_percent;
  int valid_percent;
  int rsp_ready_percent;
  int write_percent;
  int op_count;
  int set_span;
  int tag_span;
  int poison_percent;
  int b_error_percent;
  int clean_percent;
  bit mid_reset;
  bit check_caps;
  bit measure;
  longint cycle;
  int sync_percent;
  int sweep_per_mille;
  int fail_percent;
  int isolation_cap;
  bit writeback_mix;

  typedef enum {
    ReadyFree,
    ReadyAwWithW,
    ReadyAwAfterW,
    ReadyWAfterAw,
    ReadyBoth
  } ready_mode_e;

  ready_mode_e ready_mode;

  // ---------------------------------------------------------------------------
  // Reference: flat memory in acceptance order
  // ---------------------------------------------------------------------------

  typedef struct {
    mc_op_e op;
    logic   write;
    logic   error;
    bit     error_free;
    line_t  data;
    longint line;
    int     order;
    int     version;
    dom_t   domain;
    longint valid_cycle;
  } expect_t;

  // Every value written to a line in acceptance order, so that the DRAM image
  // of a line can be told apart as older or newer than a given write
  line_t write_log[longint][$];
  int answered_version[longint];
  int sweep_snapshot[Clients][256][longint];
  bit lost[longint];
  int sync_answers;
  int sweep_answers;
  int sweeps_outstanding;
  int most_sweeps_outstanding;
  int answered_during_sweeps;
  int aw_count;
  int failed_writes;
  int domain_limit[Cfg.NumDomains];
  int domain_outstanding[Cfg.NumDomains];
  longint valid_since[Clients];
  longint worst_hit_latency;
  int hit_domain;
  int miss_domain;
  int miss_answers;
  // Both ports carry the capped domain; port 1 keeps one of its misses at a time
  // and queues a hit right behind it, whose latency counts from the miss
  bit shared_ports;
  int side_misses;
  int side_miss_answers;
  bit side_hit_next;
  longint side_presented;
  longint recent_lines[$];

  line_t flat[longint];
  line_t dram[longint];
  // Data checks cover order across the ports; these check it within a port
  int accept_order[Clients][longint];
  int response_order[Clients][longint];
  expect_t expected[Clients][256];
  bit outstanding[Clients][256];
  int outstanding_count[Clients];
  int issued;
  int answered;
  int next_id[Clients];
  bit generating;
  bit port_enable[Clients];
  logic last_error[Clients];
  int dram_error_pulses;
  int injected_errors;

  function automatic line_t initial_line(longint line);
    line_t value;
    for (int word = 0; word < 16; word++) begin
      value[word*32+:32] = 32'(line * 32'h9e37_79b1) ^ 32'(word * 32'h0101_0101) ^ 32'h5a5a_0000;
    end
    return value;
  endfunction

  function automatic line_t dram_line(longint line);
    return dram.exists(line) ? dram[line] : initial_line(line);
  endfunction

  function automatic line_t flat_line(longint line);
    return flat.exists(line) ? flat[line] : initial_line(line);
  endfunction

  // Lines that always fail their fill in the error test, read only
  function automatic bit poisoned(longint line);
    return poison_percent != 0 && ((line * 7 + 3) % 100) < poison_percent;
  endfunction

  // Lines whose write-backs fail in the write error test; the update is lost
  function automatic bit failing(longint line);
    return fail_percent != 0 && ((line * 13 + 5) % 100) < fail_percent;
  endfunction

  function automatic int line_version(longint line);
    return write_log.exists(line) ? write_log[line].size() - 1 : -1;
  endfunction

  // Version of the line in DRAM: -1 for its initial value, -2 for data that
  // was never written to it
  function automatic int dram_version(longint line);
    line_t value;
    value = dram_line(line);
    if (write_log.exists(line)) begin
      for (int version = write_log[line].size() - 1; version >= 0; version--) begin
        if (write_log[line][version] === value) return version;
      end
    end
    if (value === initial_line(line)) return -1;
    return -2;
  endfunction

  function automatic longint pick_line();
    longint set_index;
    longint tag;
    set_index = longint'($urandom_range(set_span - 1, 0));
    tag = longint'($urandom_range(tag_span - 1, 0));
    return 64'h100_0000 + tag * Sets + set_index;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Client drivers and response checks
  // ---------------------------------------------------------------------------

  task automatic accept(int client);
    longint  line;
    expect_t entry;
    line = longint'(req[client].addr >> 6);
    entry.op = req[client].op;
    entry.write = req[client].op == McWrite;
    entry.line = line;
    entry.domain = req[client].domain;
    entry.valid_cycle = valid_since[client];
    entry.error = poisoned(line);
    entry.error_free = 1'b0;
    entry.version = line_version(line);
    entry.order = 0;
    entry.data = '0;
    unique case (req[client].op)
      McWrite: begin
        if (poisoned(line)) $fatal(1, "write generated to a poisoned line");
        flat[line] = req[client].wdata;
        write_log[line].push_back(req[client].wdata);
        entry.version = line_version(line);
      end
      McRead: entry.data = flat_line(line);
      McWriteBack: begin
        // A good line's answer waits only for writes of that line
        entry.error_free = failing(line);
      end
      McWriteBackAll: begin
        entry.error = 1'b0;
        entry.error_free = fail_percent != 0;
        sweep_snapshot[client][req[client].id] = answered_version;
        sweeps_outstanding++;
        if (sweeps_outstanding > most_sweeps_outstanding) begin
          most_sweeps_outstanding = sweeps_outstanding;
        end
      end
    endcase
    if (req[client].op inside {McRead, McWrite}) begin
      if (!accept_order[client].exists(line)) accept_order[client][line] = 0;
      entry.order = accept_order[client][line];
      accept_order[client][line]++;
    end
    domain_outstanding[req[client].domain]++;
    if (client == 1 && int'(req[client].domain) == miss_domain) side_misses++;
    if (outstanding[client][req[client].id]) $fatal(1, "id reused while outstanding");
    expected[client][req[client].id] = entry;
    outstanding[client][req[client].id] = 1'b1;
    outstanding_count[client]++;
    issued++;
  endtask

  task automatic check_response(int client);
    expect_t entry;
    int id;
    id = int'(rsp[client].id);
    if (!outstanding[client][id]) begin
      $error("client %0d: response for id %0d with nothing outstanding", client, id);
      return;
    end
    entry = expected[client][id];
    last_error[client] = rsp[client].error;
    outstanding[client][id] = 1'b0;
    outstanding_count[client]--;
    domain_outstanding[entry.domain]--;
    answered++;
    if (sweeps_outstanding != 0 && entry.op inside {McRead, McWrite}) answered_during_sweeps++;
    if (rsp[client].op !== entry.op) begin
      $error("client %0d id %0d: answered as op %0d, sent as %0d", client, id, rsp[client].op,
             entry.op);
    end
    if (rsp[client].error !== entry.error && !entry.error_free) begin
      $error("client %0d id %0d line %0h: error %0b, expected %0b", client, id, entry.line,
             rsp[client].error, entry.error);
    end
    if (entry.op == McWrite && !entry.error) begin
      if (!answered_version.exists(
              entry.line
          ) || answered_version[entry.line] < entry.version) begin
        answered_version[entry.line] = entry.version;
      end
    end
    if (int'(entry.domain) == hit_domain) begin
      if (cycle - entry.valid_cycle > worst_hit_latency) begin
        worst_hit_latency = cycle - entry.valid_cycle;
      end
    end
    if (int'(entry.domain) == miss_domain) miss_answers++;
    if (client == 1 && int'(entry.domain) == miss_domain) begin
      side_misses--;
      side_miss_answers++;
    end
    if (entry.op == McWriteBack) begin
      sync_answers++;
      check_durable(entry.line, entry.version, rsp[client].error, $sformatf(
                    "write-back id %0d of client %0d", id, client));
      return;
    end
    if (entry.op == McWriteBackAll) begin
      sweep_answers++;
      sweeps_outstanding--;
      foreach (sweep_snapshot[client][id][line]) begin
        check_durable(line, sweep_snapshot[client][id][line], rsp[client].error, $sformatf(
                      "write-back of all, id %0d of client %0d", id, client));
      end
      sweep_snapshot[client][id].delete();
      return;
    end
    // A line whose write-back failed may be read back from its older DRAM copy
    if (!entry.write && !entry.error && !lost.exists(
            entry.line
        ) && rsp[client].rdata !== entry.data) begin
      $error("client %0d id %0d line %0h: read data differs from the flat model", client, id,
             entry.line);
    end
    if (!response_order[client].exists(entry.line)) response_order[client][entry.line] = 0;
    if (response_order[client][entry.line] != entry.order) begin
      $error("client %0d line %0h answered out of order (got %0d, expected %0d)", client,
             entry.line, entry.order, response_order[client][entry.line]);
    end
    response_order[client][entry.line] = entry.order + 1;
  endtask

  // At a write-back answer DRAM holds the line as of the request or newer.
  // Lines whose update was lost are left out.
  function automatic void check_durable(longint line, int version, logic error, string what);
    int held;
    if (lost.exists(line)) return;
    held = dram_version(line);
    if (held == -2) $error("%s: DRAM line %0h holds data never written", what, line);
    else if (held < version) begin
      $error("%s: DRAM line %0h at version %0d, expected at least %0d", what, line, held, version);
    end
  endfunction

  function automatic void new_request(int client);
    longint line;
    bit write;
    bit fresh;
    int pick;
    dom_t domain;
    mc_op_e op;
    line = pick_line();
    write = ($urandom_range(99, 0) < write_percent) && !poisoned(line);
    domain = dom_t'($urandom_range(Cfg.NumDomains - 1, 0));
    op = write ? McWrite : McRead;
    pick = $urandom_range(999, 0);
    if (pick < sweep_per_mille) op = McWriteBackAll;
    else if (pick < sweep_per_mille + 10 * sync_percent && !poisoned(line)) op = McWriteBack;
    // Isolation test: one domain misses on fresh lines, the other hits warm ones
    // Capped lines are now and then written and used again, on either port, so
    // that requests meet waiting requests of their line
    fresh = 1'b1;
    if (miss_domain >= 0 && shared_ports) begin
      if (client == 0 || (side_misses == 0 && !side_hit_next && $urandom_range(7, 0) == 0)) begin
        domain = dom_t'(miss_domain);
        line = 64'h400_0000 + longint'($urandom_range(1 << 20, 0));
        op = $urandom_range(99, 0) < 30 ? McWrite : McRead;
        if (recent_lines.size() != 0 && $urandom_range(3, 0) == 0) begin
          line  = recent_lines[$urandom_range(recent_lines.size()-1, 0)];
          fresh = 1'b0;
        end
        if (fresh) begin
          recent_lines.push_back(line);
          if (recent_lines.size() > 8) void'(recent_lines.pop_front());
        end
      end else begin
        domain = dom_t'(hit_domain);
        line   = 64'h100_0000 + longint'($urandom_range(3, 0));
      end
    end else if (miss_domain >= 0) begin
      if ($urandom_range(1, 0) == 0) begin
        domain = dom_t'(miss_domain);
        line = 64'h400_0000 + longint'($urandom_range(1 << 20, 0));
        op = McRead;
      end else begin
        domain = dom_t'(hit_domain);
        line   = 64'h100_0000 + longint'($urandom_range(3, 0));
      end
    end
    if (domain_limit[domain] != 0 && domain_outstanding[domain] >= domain_limit[domain]) return;
    req[client] = '0;
    req[client].id = 8'(next_id[client]);
    req[client].op = op;
    req[client].addr = dram_addr_t'(line << 6) | dram_addr_t'($urandom_range(63, 0));
    req[client].domain = domain;
    req[client].wdata = random_line();
    next_id[client] = (next_id[client] + 1) % 256;
    valid_since[client] = cycle;
    if (shared_ports && client == 1) begin
      if (side_hit_next) valid_since[client] = side_presented;
      // A reused line may wait behind its own older request, so only a hit
      // behind a fresh miss is timed from that miss
      side_hit_next  = int'(domain) == miss_domain && fresh;
      side_presented = cycle;
    end
  endfunction

  // Requests of the directed sequences, ahead of the generated ones
  typedef struct {
    mc_op_e op;
    longint line;
    line_t  data;
  } script_t;

  script_t script[Clients][$];

  task automatic drive_script(int client);
    script_t step;
    step = script[client].pop_front();
    req[client] = '0;
    req[client].id = 8'(next_id[client]);
    req[client].op = step.op;
    req[client].addr = dram_addr_t'(step.line << 6);
    req[client].domain = '0;
    req[client].wdata = step.data;
    next_id[client] = (next_id[client] + 1) % 256;
    valid_since[client] = cycle;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < Clients; client++) begin
        rsp_ready[client] <= 1'b0;
      end
    end else begin
      for (int client = 0; client < Clients; client++) begin
        if (rsp_valid[client] && rsp_ready[client]) check_response(client);
        rsp_ready[client] <= $urandom_range(99, 0) < rsp_ready_percent;
      end
    end
  end

  always @(posedge clk) begin
    bit taken[Clients];
    for (int client = 0; client < Clients; client++) begin
      taken[client] = req_valid[client] && req_ready[client];
    end
    if (taken[0] && taken[1] && (req[0].addr >> 6) == (req[1].addr >> 6)) begin
      $error("both ports accepted one line in the same cycle");
    end
    for (int client = 0; client < Clients; client++) begin
      if (!rst_n) req_valid[client] <= 1'b0;
      if (taken[client]) begin
        accept(client);
        req_valid[client] <= 1'b0;
      end
      if ((!req_valid[client] || taken[client]) && rst_n && script[client].size() != 0 &&
          !outstanding[client][next_id[client]]) begin
        drive_script(client);
        req_valid[client] <= 1'b1;
      end else if ((!req_valid[client] || taken[client]) && generating && port_enable[client] &&
          issued < op_count &&
          !outstanding[client][next_id[client]] && $urandom_range(
              99, 0
          ) < valid_percent) begin
        int previous_id;
        previous_id = next_id[client];
        new_request(client);
        if (next_id[client] != previous_id) req_valid[client] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM model: out of order by ID, back-pressure on every channel
  // ---------------------------------------------------------------------------

  typedef struct {
    int     id;
    longint line;
    longint due;
    int     beat;
    bit     started;
    line_t  data;
  } read_t;

  typedef struct {
    int     id;
    longint line;
    longint due;
    line_t  data;
  } write_t;

  read_t reads[$];
  write_t addresses[$];
  line_t bursts[$];
  write_t writes[$];
  int current_read;
  int current_write;
  int write_beat;
  line_t write_data;
  int data_ahead;

  // Write channel readies
  // Every mode but free holds a READY until the other channel of its burst
  // has been seen, so the readies follow the cache's valids in the same
  // cycle. The state they read is copied at the clock edge, which keeps the
  // model free of races with the cache.
  logic aw_coin;
  logic w_coin;
  int addresses_waiting;
  int bursts_waiting;
  logic beat_taken;
  logic address_seen;
  logic data_seen;

  always_comb begin
    address_seen = addresses_waiting > 0 || (dram_aw_valid && bursts_waiting == 0);
    data_seen = bursts_waiting > 0 || (addresses_waiting == 0 && (beat_taken || dram_w_valid));
    dram_aw_ready = aw_coin;
    dram_w_ready = w_coin;
    case (ready_mode)
      ReadyAwWithW: begin
        dram_aw_ready = aw_coin && dram_w_valid && addresses_waiting == 0 && !beat_taken;
        if (addresses_waiting == 0) dram_w_ready = dram_aw_valid && dram_aw_ready;
      end
      ReadyAwAfterW: dram_aw_ready = aw_coin && data_seen;
      ReadyWAfterAw: dram_w_ready = w_coin && address_seen;
      ReadyBoth: begin
        dram_aw_ready = aw_coin && data_seen;
        dram_w_ready  = w_coin && address_seen;
      end
      default: ;
    endcase
  end

  function automatic longint due_time();
    return cycle + longint'(latency) + longint'($urandom_range(latency / 2 + 1, 0));
  endfunction

  task automatic dram_reset();
    reads.delete();
    addresses.delete();
    bursts.delete();
    writes.delete();
    current_read = -1;
    current_write = -1;
    write_beat = 0;
    dram_r_valid <= 1'b0;
    dram_b_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_reset();
      dram_ar_ready <= 1'b0;
      aw_coin <= 1'b0;
      w_coin <= 1'b0;
      addresses_waiting <= 0;
      bursts_waiting <= 0;
      beat_taken <= 1'b0;
    end else begin
      // Read address
      if (dram_ar_valid && dram_ar_ready) begin
        read_t entry;
        if (dram_ar.len != 8'd1) $error("AR len %0d is not a two-beat burst", dram_ar.len);
        if (dram_ar.addr[5:0] != 6'd0) $error("AR address not line aligned");
        foreach (reads[index]) begin
          if (reads[index].id == int'(dram_ar.id))
            $error("AR id %0d reused while in flight", dram_ar.id);
        end
        entry.id = int'(dram_ar.id);
        entry.line = longint'(dram_ar.addr >> 6);
        entry.due = due_time();
        entry.beat = 0;
        entry.started = 1'b0;
        reads.push_back(entry);
      end

      // Read data, bursts interleaved at random
      if (dram_r_valid && dram_r_ready) begin
        reads[current_read].beat++;
        if (reads[current_read].beat == 2) reads.delete(current_read);
        current_read = -1;
      end
      if (current_read < 0) begin
        int ready_reads[$];
        ready_reads.delete();
        foreach (reads[index]) if (reads[index].due <= cycle) ready_reads.push_back(index);
        if (ready_reads.size() > 0 && $urandom_range(99, 0) < ready_percent) begin
          current_read = ready_reads[$urandom_range(ready_reads.size()-1, 0)];
          if (!reads[current_read].started) begin
            reads[current_read].data = dram_line(reads[current_read].line);
            reads[current_read].started = 1'b1;
          end
          dram_r <= '0;
          dram_r.id <= daxi_id_t'(reads[current_read].id);
          dram_r.data <= reads[current_read].beat == 0 ? reads[current_read].data[255:0] :
              reads[current_read].data[511:256];
          dram_r.last <= reads[current_read].beat == 1;
          if (poisoned(reads[current_read].line)) begin
            dram_r.resp <= 2'b10;
            injected_errors++;
          end
          dram_r_valid <= 1'b1;
        end else begin
          dram_r_valid <= 1'b0;
        end
      end

      // Write address and data, paired in order whichever comes first
      if (dram_aw_valid && dram_aw_ready) begin
        write_t entry;
        aw_count++;
        if (dram_aw.len != 8'd1) $error("AW len %0d is not a two-beat burst", dram_aw.len);
        entry.id   = int'(dram_aw.id);
        entry.line = longint'(dram_aw.addr >> 6);
        addresses.push_back(entry);
      end
      if (dram_w_valid && dram_w_ready) begin
        if (write_beat == 0 && addresses.size() == 0) data_ahead++;
        if (dram_w.strb != '1) $error("write-back with partial strobes");
        if (write_beat == 0) write_data[255:0] = dram_w.data;
        else write_data[511:256] = dram_w.data;
        if (dram_w.last != (write_beat == 1)) $error("W last on the wrong beat");
        write_beat++;
        if (write_beat == 2) begin
          bursts.push_back(write_data);
          write_beat = 0;
        end
      end
      while (addresses.size() != 0 && bursts.size() != 0) begin
        write_t entry;
        entry = addresses.pop_front();
        entry.data = bursts.pop_front();
        entry.due = due_time() - longint'(latency / 2);
        foreach (writes[index]) begin
          if (writes[index].id == entry.id) $error("AW id %0d reused while in flight", entry.id);
        end
        writes.push_back(entry);
      end

      // Write responses; the data lands when its response is sent
      if (dram_b_valid && dram_b_ready) begin
        dram_b_valid <= 1'b0;
        current_write = -1;
      end
      if (current_write < 0 || (dram_b_valid && dram_b_ready)) begin
        int ready_writes[$];
        ready_writes.delete();
        foreach (writes[index]) if (writes[index].due <= cycle) ready_writes.push_back(index);
        if (ready_writes.size() > 0 && $urandom_range(99, 0) < ready_percent) begin
          int pick;
          pick = ready_writes[$urandom_range(ready_writes.size()-1, 0)];
          dram_b <= '0;
          dram_b.id <= daxi_id_t'(writes[pick].id);
          if (failing(writes[pick].line)) begin
            dram_b.resp <= 2'b10;
            injected_errors++;
            failed_writes++;
            lost[writes[pick].line] = 1'b1;
          end else begin
            dram[writes[pick].line] = writes[pick].data;
          end
          if ($urandom_range(99, 0) < b_error_percent) begin
            dram_b.resp <= 2'b10;
            injected_errors++;
          end
          dram_b_valid <= 1'b1;
          current_write = 0;
          writes.delete(pick);
        end
      end

      dram_ar_ready <= $urandom_range(99, 0) < ready_percent;
      aw_coin <= $urandom_range(99, 0) < ready_percent;
      w_coin <= $urandom_range(99, 0) < ready_percent;
      addresses_waiting <= addresses.size();
      bursts_waiting <= bursts.size();
      beat_taken <= write_beat == 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // MSHR and write-back state for a hang
  task automatic dump_state();
    for (int m = 0; m < Cfg.NumMshrs; m++) begin
      $display("mshr %0d valid %0b state %0d line %0h way %0d (%0b) retry %0b wb wait %b", m,
               dut.u_mshr.mshr_valid[m], dut.u_mshr.mshr_state[m], dut.u_mshr.mshr_line[m],
               dut.u_mshr.mshr_way[m], dut.u_mshr.mshr_has_way[m], dut.u_mshr.mshr_retry[m],
               dut.u_mshr.mshr_wb_wait[m]);
    end
    for (int slot = 0; slot < 8; slot++) begin
      $display("write-back slot %0d busy %0b sent %0b line %0h after %b", slot,
               dut.u_wb.slot_busy[slot], dut.u_wb.slot_sent[slot], dut.u_wb.slot_line[slot],
               dut.u_wb.slot_after[slot]);
    end
    $display("write sender state %0d slot %0d, DRAM holds %0d addresses and %0d bursts unpaired",
             dut.u_wb.send_state, dut.u_wb.send_slot, addresses.size(), bursts.size());
    $display("queue entries %0d, %0d requests issued, %0d answered", dut.entry_used, issued,
             answered);
  endtask

  // A hang shows as requests outstanding with no answer for a long time
  int stalled_cycles;
  int answered_before;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      dump_state();
      $fatal(1, "watchdog: test did not finish");
    end
    if (rst_n && outstanding_count[0] + outstanding_count[1] != 0 && answered == answered_before) begin
      stalled_cycles++;
    end else begin
      stalled_cycles = 0;
    end
    answered_before = answered;
    if (stalled_cycles > StallCycles) begin
      dump_state();
      $fatal(1, "watchdog: no answer for %0d cycles with %0d requests outstanding", StallCycles,
             outstanding_count[0] + outstanding_count[1]);
    end
    if (rst_n && events.dram_error) dram_error_pulses++;
    if (rst_n && check_caps) begin
      for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
        if (dom_cfg[domain].mshr_cap != 0 &&
            int'(dut.u_mshr.domain_active[domain]) > int'(dom_cfg[domain].mshr_cap)) begin
          $error("domain %0d has %0d misses outstanding over its cap %0d", domain,
                 dut.u_mshr.domain_active[domain], dom_cfg[domain].mshr_cap);
        end
        if (dom_cfg[domain].mshr_cap != 0 &&
            int'(dut.u_mshr.domain_parked[domain]) > int'(dom_cfg[domain].mshr_cap)) begin
          $error("domain %0d has %0d misses parked over its cap %0d", domain,
                 dut.u_mshr.domain_parked[domain], dom_cfg[domain].mshr_cap);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((outstanding_count[0] + outstanding_count[1]) != 0 || req_valid[0] || req_valid[1]) begin
      @(posedge clk);
      guard++;
      if (guard > 100_000) $fatal(1, "responses missing after traffic stopped");
    end
  endtask

  task automatic clean_and_compare();
    int guard;
    @(posedge clk);
    clean_req <= 1'b1;
    @(posedge clk);
    clean_req <= 1'b0;
    @(posedge clk);
    if (!clean_busy) $error("clean_busy not raised after clean_req");
    guard = 0;
    while (clean_busy) begin
      @(posedge clk);
      guard++;
      if (guard > 100_000) $fatal(1, "clean never finished");
    end
    repeat (4) @(posedge clk);
    if (!idle) $error("cache not idle after clean with no traffic");
    foreach (flat[line]) begin
      if (dram_line(line) !== flat[line] && !lost.exists(line))
        $error("DRAM image differs from the flat model at line %0h", line);
    end
    $display("clean compared %0d lines", flat.num());
  endtask

  // A clean restarted while a step of the old scan is in flight must still
  // write back a line of set 0 dirtied after the first scan passed it.
  task automatic restart_clean();
    int guard;
    clean_req <= 1'b1;
    @(posedge clk);
    clean_req <= 1'b0;
    repeat (20) @(posedge clk);
    set_span = 1;
    write_percent = 100;
    op_count = issued + 4;
    generating = 1'b1;
    while (issued < op_count) @(posedge clk);
    generating = 1'b0;
    wait_drained();
    guard = 0;
    while (!(dut.clean_go && dut.scan_set != '0)) begin
      @(posedge clk);
      guard++;
      if (guard > 100_000) $fatal(1, "no clean step in flight to restart on");
    end
    clean_req <= 1'b1;
    @(posedge clk);
    clean_req <= 1'b0;
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    // Transfers at this edge still count, since the cache saw them before reset
    @(posedge clk);
    for (int client = 0; client < Clients; client++) begin
      for (int id = 0; id < 256; id++) outstanding[client][id] = 1'b0;
      outstanding_count[client] = 0;
    end
    repeat (2) @(posedge clk);
    // Dirty lines are lost, so the reference restarts from the DRAM image
    foreach (flat[line]) begin
      flat[line] = dram_line(line);
      write_log[line].push_back(flat[line]);
    end
    for (int domain = 0; domain < Cfg.NumDomains; domain++) domain_outstanding[domain] = 0;
    side_misses = 0;
    for (int client = 0; client < Clients; client++) begin
      for (int id = 0; id < 256; id++) sweep_snapshot[client][id].delete();
    end
    sweeps_outstanding = 0;
    for (int client = 0; client < Clients; client++) begin
      accept_order[client].delete();
      response_order[client].delete();
    end
    rst_n <= 1'b1;
  endtask

  task automatic check_sweep();
    int low_cycles;
    low_cycles = 0;
    while (!req_ready[0] && !req_ready[1]) begin
      @(posedge clk);
      low_cycles++;
      if (low_cycles > 10 * Sets) $fatal(1, "request ports never became ready");
    end
    if (low_cycles < Sets) $error("ports ready after %0d cycles, before the tag sweep", low_cycles);
  endtask

  task automatic issue(int client, mc_op_e op, longint line, line_t data);
    script_t step;
    step.op   = op;
    step.line = line;
    step.data = data;
    script[client].push_back(step);
  endtask

  // Every request answered and every write-back acknowledged
  task automatic settle();
    int guard;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (guard > 100_000) $fatal(1, "cache did not settle");
    end while (script[0].size() != 0 || script[1].size() != 0 || req_valid[0] || req_valid[1] ||
               (outstanding_count[0] + outstanding_count[1]) != 0 || !idle);
  endtask

  function automatic longint line_of(int set_index, int tag, bit want_failing);
    longint line;
    for (int step = 0; step < 1000; step++) begin
      line = 64'h100_0000 + longint'(tag + step) * Sets + longint'(set_index);
      if (failing(line) == want_failing) return line;
    end
    $fatal(1, "no line of the wanted kind");
    return 0;
  endfunction

  // Write-back of a dirty, a clean and an absent line, and of a line whose
  // clean is still waiting for its write response
  task automatic directed_writeback();
    longint line;
    int writes_before;
    line = line_of(3, 0, 1'b0);
    issue(0, McWrite, line, random_line());
    settle();
    writes_before = aw_count;
    issue(0, McWriteBack, line, '0);
    settle();
    if (aw_count != writes_before + 1)
      $error("write-back of a dirty line wrote %0d lines", aw_count - writes_before);
    writes_before = aw_count;
    issue(1, McWriteBack, line, '0);
    settle();
    if (aw_count != writes_before) $error("write-back of a clean line wrote to DRAM");
    issue(0, McWriteBack, line_of(5, 40, 1'b0), '0);
    settle();
    if (aw_count != writes_before) $error("write-back of an absent line wrote to DRAM");
    for (int round = 0; round < 8; round++) begin
      line = line_of(round, 3, 1'b0);
      issue(0, McWrite, line, random_line());
      settle();
      clean_req <= 1'b1;
      @(posedge clk);
      clean_req <= 1'b0;
      repeat (round * 4) @(posedge clk);
      issue(1, McWriteBack, line, '0);
      settle();
    end
    if (sync_answers != 11) $error("%0d write-backs answered, expected 11", sync_answers);
  endtask

  // A write-back and writes of its line presented together on both ports
  task automatic directed_race();
    longint line;
    for (int round = 0; round < 200; round++) begin
      line = line_of($urandom_range(3, 0), $urandom_range(11, 0), 1'b0);
      issue(0, McWrite, line, random_line());
      issue(0, McWriteBack, line, '0);
      if (round % 2 == 0) issue(1, McWrite, line, random_line());
      else issue(0, McWrite, line, random_line());
      issue(1, McRead, line, '0);
      if (round % 4 == 0) settle();
    end
    settle();
  endtask

  // A second write-back of all lines asked for while the first one's sweep
  // runs, with traffic on both ports all along
  task automatic directed_two_sweeps();
    int guard;
    for (int line = 0; line < 200; line++)
      issue(line % 2, McWrite, line_of(line % Sets, line / Sets, 1'b0), random_line());
    settle();
    generating = 1'b1;
    issue(0, McWriteBackAll, 0, '0);
    guard = 0;
    while (!dut.u_rsp.scan_running) begin
      @(posedge clk);
      if (++guard > 1000) $fatal(1, "sweep never started");
    end
    repeat (20) @(posedge clk);
    for (int line = 0; line < 40; line++)
      issue(1, McWrite, line_of(line % Sets, 20 + line / Sets, 1'b0), random_line());
    issue(1, McWriteBackAll, 0, '0);
    guard = 0;
    while (sweeps_outstanding != 0 || script[1].size() != 0) begin
      @(posedge clk);
      if (++guard > 100_000) $fatal(1, "write-backs of all lines never answered");
    end
    generating = 1'b0;
    wait_drained();
    if (most_sweeps_outstanding < 2) begin
      $error("never two write-backs of all lines outstanding (at most %0d)",
             most_sweeps_outstanding);
    end
  endtask

  // Errors on write responses of each kind, each answer checked against the
  // lines the model knows to be dirty
  task automatic directed_errors();
    longint bad;
    longint good;
    int pulses;
    pulses = dram_error_pulses;

    // Write-back of a dirty line that fails, then of the same line now clean
    bad = line_of(1, 0, 1'b1);
    issue(0, McWrite, bad, random_line());
    settle();
    issue(0, McWriteBack, bad, '0);
    settle();
    if (last_error[0] !== 1'b1) $error("failed write-back answered without error");
    issue(0, McWriteBack, bad, '0);
    settle();
    if (last_error[0] !== 1'b0) $error("write-back of a clean line answered with error");

    // A good line beside it
    good = line_of(1, 0, 1'b0);
    issue(1, McWrite, good, random_line());
    settle();
    issue(1, McWriteBack, good, '0);
    settle();
    if (last_error[1] !== 1'b0) $error("good write-back answered with error");

    // Write-back of all lines with one failing line among the dirty ones
    issue(0, McWrite, line_of(2, 0, 1'b1), random_line());
    issue(0, McWrite, line_of(4, 0, 1'b0), random_line());
    issue(1, McWrite, line_of(6, 0, 1'b0), random_line());
    settle();
    issue(1, McWriteBackAll, 0, '0);
    settle();
    if (last_error[1] !== 1'b1) $error("write-back of all lines missed a failed write");
    issue(0, McWriteBackAll, 0, '0);
    settle();
    if (last_error[0] !== 1'b0) $error("write-back of all clean lines answered with error");

    // Eviction of a failing dirty line, with domain 0 kept to one way
    dom_cfg[0].way_mask = 8'h01;
    bad = line_of(9, 0, 1'b1);
    issue(0, McWrite, bad, random_line());
    settle();
    issue(0, McRead, line_of(9, 60, 1'b0), '0);
    settle();
    dom_cfg[0].way_mask = 8'h00;

    // Clean of a failing dirty line
    issue(0, McWrite, line_of(11, 0, 1'b1), random_line());
    settle();
    clean_req <= 1'b1;
    @(posedge clk);
    clean_req <= 1'b0;
    settle();

    if (dram_error_pulses - pulses != failed_writes) begin
      $error("%0d dram_error pulses for %0d failed write responses", dram_error_pulses - pulses,
             failed_writes);
    end
    if (failed_writes != 4) $error("%0d failed write responses, expected 4", failed_writes);
  endtask

  task automatic measure_hits();
    int accepted;
    int cycles;
    // Warm a few lines that all fit
    set_span = 4;
    tag_span = 2;
    write_percent = 0;
    generating = 1'b1;
    op_count = issued + 64;
    while (issued < op_count) @(posedge clk);
    generating = 1'b0;
    wait_drained();
    // One port, then both ports, back to back
    for (int ports = 1; ports <= 2; ports++) begin
      accepted = 0;
      cycles = 0;
      valid_percent = 100;
      rsp_ready_percent = 100;
      op_count = issued + 2000;
      port_enable[1] = ports == 2;
      generating = 1'b1;
      // Count from the first accepted request to the last
      while (!(req_valid[0] && req_ready[0])) @(posedge clk);
      while (issued < op_count) begin
        if (req_valid[0] && req_ready[0]) accepted++;
        if (req_valid[1] && req_ready[1]) accepted++;
        cycles++;
        @(posedge clk);
      end
      generating = 1'b0;
      port_enable[1] = 1'b1;
      $display("hit throughput, %0d port(s): %0d hits in %0d cycles (%0d.%02d per cycle)", ports,
               accepted, cycles, accepted / cycles, (accepted * 100 / cycles) % 100);
      if (accepted * 100 < cycles * 95) $error("hit throughput under 0.95 per cycle");
      wait_drained();
    end
  endtask

  initial begin
    string ready_name;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 60;
    if (!$value$plusargs("ready=%s", ready_name)) ready_name = "free";
    case (ready_name)
      "free": ready_mode = ReadyFree;
      "aw_with_w": ready_mode = ReadyAwWithW;
      "aw_after_w": ready_mode = ReadyAwAfterW;
      "w_after_aw": ready_mode = ReadyWAfterAw;
      "both": ready_mode = ReadyBoth;
      default: $fatal(1, "unknown ready mode %s", ready_name);
    endcase
    void'($urandom(seed));
    ready_percent = 80;
    valid_percent = 70;
    rsp_ready_percent = 80;
    write_percent = 40;
    op_count = 20000;
    set_span = Sets;
    tag_span = 16;
    poison_percent = 0;
    b_error_percent = 0;
    clean_percent = 0;
    mid_reset = 1'b0;
    check_caps = 1'b0;
    measure = 1'b0;
    sync_percent = 0;
    sweep_per_mille = 0;
    fail_percent = 0;
    isolation_cap = 0;
    hit_domain = -1;
    miss_domain = -1;
    worst_hit_latency = 0;
    miss_answers = 0;
    shared_ports = 1'b0;
    side_misses = 0;
    side_miss_answers = 0;
    side_hit_next = 1'b0;
    side_presented = 0;
    recent_lines.delete();
    sync_answers = 0;
    sweep_answers = 0;
    sweeps_outstanding = 0;
    most_sweeps_outstanding = 0;
    answered_during_sweeps = 0;
    aw_count = 0;
    data_ahead = 0;
    stalled_cycles = 0;
    answered_before = 0;
    writeback_mix = 1'b0;
    failed_writes = 0;
    cycle = 0;
    issued = 0;
    answered = 0;
    dram_error_pulses = 0;
    injected_errors = 0;
    generating = 1'b0;
    clean_req = 1'b0;
    glb_cfg = '0;
    for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
      domain_limit[domain] = 0;
      domain_outstanding[domain] = 0;
    end
    for (int client = 0; client < Clients; client++) begin
      req[client] = '0;
      next_id[client] = 0;
      valid_since[client] = 0;
      last_error[client] = 1'b0;
      port_enable[client] = 1'b1;
      outstanding_count[client] = 0;
      for (int id = 0; id < 256; id++) outstanding[client][id] = 1'b0;
    end
    for (int domain = 0; domain < Cfg.NumDomains; domain++) dom_cfg[domain] = '0;

    case (test)
      "random": ;
      "conflict": begin
        set_span = 2;
        tag_span = 24;
      end
      "one_way": begin
        set_span = 2;
        tag_span = 12;
        for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
          dom_cfg[domain].way_mask = 8'(1 << (domain % Ways));
        end
      end
      "overlap": begin
        set_span = 8;
        tag_span = 20;
        for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
          dom_cfg[domain].way_mask = 8'($urandom_range(255, 0));
        end
      end
      "cap": begin
        check_caps = 1'b1;
        latency = 150;
        for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
          dom_cfg[domain].mshr_cap = 6'($urandom_range(3, 0));
        end
      end
      "clean_mid": clean_percent = 1;
      "reset": mid_reset = 1'b1;
      "dram_error": begin
        poison_percent  = 10;
        b_error_percent = 5;
      end
      "hit_throughput": measure = 1'b1;
      "writeback": sync_percent = 10;
      "writeback_race": begin
        sync_percent = 20;
        set_span = 2;
        tag_span = 12;
      end
      "writeback_all": begin
        sync_percent = 5;
        sweep_per_mille = 5;
      end
      "writeback_all_two": op_count = 1_000_000;
      "writeback_mix": begin
        // 24 lines on each of 8 sets, mostly written, so many misses evict a
        // dirty line
        writeback_mix = 1'b1;
        write_percent = 70;
        set_span = 8;
        tag_span = 24;
        sync_percent = 10;
        sweep_per_mille = 4;
        op_count = 8000;
      end
      "write_error": begin
        fail_percent = 20;
        sync_percent = 10;
        sweep_per_mille = 3;
      end
      "reset_writeback": begin
        mid_reset = 1'b1;
        sync_percent = 5;
        sweep_per_mille = 5;
      end
      "cap_isolation": begin
        check_caps = 1'b1;
        latency = 200;
        rsp_ready_percent = 100;
        op_count = 4000;
        isolation_cap = 2;
        miss_domain = 1;
        hit_domain = 2;
        port_enable[1] = 1'b0;
        dom_cfg[miss_domain].mshr_cap = 6'(isolation_cap);
        domain_limit[miss_domain] = 2 * isolation_cap;
      end
      "cap_ports": begin
        check_caps = 1'b1;
        latency = 200;
        rsp_ready_percent = 100;
        op_count = 4000;
        isolation_cap = 1;
        miss_domain = 1;
        hit_domain = 2;
        shared_ports = 1'b1;
        dom_cfg[miss_domain].mshr_cap = 6'(isolation_cap);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    check_sweep();

    case (test)
      "writeback": directed_writeback();
      "writeback_race": directed_race();
      "writeback_all_two": directed_two_sweeps();
      "write_error": directed_errors();
      "cap_isolation", "cap_ports": begin
        // Warm the hit domain's lines, then measure its latency beside the misses
        for (int line = 0; line < 4; line++) issue(0, McRead, 64'h100_0000 + longint'(line), '0);
        settle();
        worst_hit_latency = 0;
      end
      default: ;
    endcase

    if (measure) begin
      measure_hits();
    end else if (test != "writeback_all_two") begin
      generating = 1'b1;
      if (mid_reset) begin
        while (issued < op_count / 2) @(posedge clk);
        apply_reset();
        // The clients keep requesting from the first cycle after reset
        @(posedge clk);
        check_sweep();
      end
      while (issued < op_count) begin
        @(posedge clk);
        if (clean_percent != 0 && !clean_req && $urandom_range(999, 0) < 10 * clean_percent) begin
          clean_req <= 1'b1;
        end else begin
          clean_req <= 1'b0;
        end
      end
      clean_req <= 1'b0;
      generating = 1'b0;
      wait_drained();
    end

    if (poison_percent != 0) begin
      if (dram_error_pulses == 0)
        $error("no dram_error event for %0d injected errors", injected_errors);
      $display("dram_error pulses %0d for %0d injected error beats", dram_error_pulses,
               injected_errors);
    end
    if (sync_percent != 0 || sweep_per_mille != 0 || test == "writeback_all_two") begin
      $display(
          "%0d write-backs and %0d write-backs of all lines answered, at most %0d of all outstanding, %0d reads and writes answered meanwhile",
          sync_answers, sweep_answers, most_sweeps_outstanding, answered_during_sweeps);
      if (sync_percent != 0 && sync_answers == 0) $error("no write-back answered");
      if (sweep_per_mille != 0 && sweep_answers == 0) $error("no write-back of all lines answered");
      if (sweep_answers != 0 && answered_during_sweeps == 0) begin
        $error("no read or write answered while a write-back of all lines was outstanding");
      end
    end
    if (writeback_mix) begin
      $display("%0d write bursts, %0d with data taken ahead of the address", aw_count, data_ahead);
      if (aw_count < op_count / 10) $error("only %0d write bursts in a write-back test", aw_count);
      // Data goes ahead whenever the slave takes a beat before the address,
      // which every mode but aw_with_w does at random
      if (ready_mode != ReadyAwWithW && data_ahead == 0) begin
        $error("write data never taken ahead of its address");
      end
    end
    if (fail_percent != 0) begin
      $display("dram_error pulses %0d for %0d failed write responses", dram_error_pulses,
               failed_writes);
      if (dram_error_pulses != failed_writes) $error("dram_error pulses and failed writes differ");
    end
    if (miss_domain >= 0) begin
      $display("capped domain: %0d answers; worst latency of the other domain's hits %0d cycles",
               miss_answers, worst_hit_latency);
      if (miss_answers == 0) $error("capped domain made no progress");
      if (shared_ports) begin
        $display("capped domain on the hit port: %0d answers", side_miss_answers);
        if (side_miss_answers == 0) $error("capped domain made no progress on the hit port");
      end
      if (worst_hit_latency > 40) begin
        $error("hits of another domain waited %0d cycles behind the capped domain",
               worst_hit_latency);
      end
    end
    if (clean_percent != 0) restart_clean();
    clean_and_compare();
    $display("%0d requests answered, %0d cycles", answered, cycle);
    if (answered == 0) $error("no request answered");
    $display("TEST PASSED");
    $finish;
  end

endmodule
