// Unit testbench of the metadata cache against a flat memory and a DRAM model
module tb_meta_cache;

  import cbg_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgLayout;
  localparam int Ways = Cfg.CacheWays;
  localparam int Sets = Cfg.CacheBytes / LineBytes / Ways;
  localparam int Clients = McNumClients;
  localparam int WatchdogCycles = 400_000;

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

  // ---------------------------------------------------------------------------
  // Reference: flat memory in acceptance order
  // ---------------------------------------------------------------------------

  typedef struct {
    logic  write;
    logic  error;
    line_t data;
    longint line;
    int    order;
  } expect_t;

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
    entry.write = req[client].op == McWrite;
    entry.line = line;
    entry.error = poisoned(line);
    if (req[client].op == McWrite) begin
      if (poisoned(line)) $fatal(1, "write generated to a poisoned line");
      flat[line] = req[client].wdata;
      entry.data = '0;
    end else begin
      entry.data = flat_line(line);
    end
    if (!accept_order[client].exists(line)) accept_order[client][line] = 0;
    entry.order = accept_order[client][line];
    accept_order[client][line]++;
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
    outstanding[client][id] = 1'b0;
    outstanding_count[client]--;
    answered++;
    if ((rsp[client].op == McWrite) !== entry.write)
      $error("client %0d id %0d: write flag wrong", client, id);
    if (rsp[client].error !== entry.error) begin
      $error("client %0d id %0d line %0h: error %0b, expected %0b", client, id, entry.line,
             rsp[client].error, entry.error);
    end
    if (!entry.write && !entry.error && rsp[client].rdata !== entry.data) begin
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

  function automatic void new_request(int client);
    longint line;
    bit write;
    line = pick_line();
    write = ($urandom_range(99, 0) < write_percent) && !poisoned(line);
    req[client] = '0;
    req[client].id = 8'(next_id[client]);
    req[client].op = write ? McWrite : McRead;
    req[client].addr = dram_addr_t'(line << 6) | dram_addr_t'($urandom_range(63, 0));
    req[client].domain = dom_t'($urandom_range(Cfg.NumDomains - 1, 0));
    req[client].wdata = write ? random_line() : random_line();
    next_id[client] = (next_id[client] + 1) % 256;
  endfunction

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
      if ((!req_valid[client] || taken[client]) && generating && port_enable[client] &&
          issued < op_count &&
          !outstanding[client][next_id[client]] && $urandom_range(
              99, 0
          ) < valid_percent) begin
        new_request(client);
        req_valid[client] <= 1'b1;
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
  write_t writes[$];
  int current_read;
  int current_write;
  int write_beat;
  line_t write_data;

  function automatic longint due_time();
    return cycle + longint'(latency) + longint'($urandom_range(latency / 2 + 1, 0));
  endfunction

  task automatic dram_reset();
    reads.delete();
    addresses.delete();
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
      dram_aw_ready <= 1'b0;
      dram_w_ready  <= 1'b0;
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

      // Write address and data
      if (dram_aw_valid && dram_aw_ready) begin
        write_t entry;
        if (dram_aw.len != 8'd1) $error("AW len %0d is not a two-beat burst", dram_aw.len);
        entry.id   = int'(dram_aw.id);
        entry.line = longint'(dram_aw.addr >> 6);
        addresses.push_back(entry);
      end
      if (dram_w_valid && dram_w_ready) begin
        if (addresses.size() == 0) $error("W beat ahead of its AW");
        if (dram_w.strb != '1) $error("write-back with partial strobes");
        if (write_beat == 0) write_data[255:0] = dram_w.data;
        else write_data[511:256] = dram_w.data;
        if (dram_w.last != (write_beat == 1)) $error("W last on the wrong beat");
        write_beat++;
        if (write_beat == 2) begin
          write_t entry;
          entry = addresses.pop_front();
          entry.data = write_data;
          entry.due = due_time() - longint'(latency / 2);
          foreach (writes[index]) begin
            if (writes[index].id == entry.id) $error("AW id %0d reused while in flight", entry.id);
          end
          writes.push_back(entry);
          write_beat = 0;
        end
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
          dram[writes[pick].line] = writes[pick].data;
          dram_b <= '0;
          dram_b.id <= daxi_id_t'(writes[pick].id);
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
      dram_aw_ready <= $urandom_range(99, 0) < ready_percent;
      dram_w_ready  <= $urandom_range(99, 0) < ready_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // MSHR and write-back state for a hang
  task automatic dump_state();
    for (int m = 0; m < Cfg.NumMshrs; m++) begin
      $display("mshr %0d valid %0b state %0d line %0h way %0d (%0b) retry %0b wb wait %b", m,
               dut.mshr_valid[m], dut.mshr_state[m], dut.mshr_line[m], dut.mshr_way[m],
               dut.mshr_has_way[m], dut.mshr_retry[m], dut.mshr_wb_wait[m]);
    end
    for (int slot = 0; slot < 8; slot++) begin
      $display("write-back slot %0d busy %0b sent %0b line %0h after %b", slot,
               dut.u_wb.slot_busy[slot], dut.u_wb.slot_sent[slot], dut.u_wb.slot_line[slot],
               dut.u_wb.slot_after[slot]);
    end
    $display("queue entries %0d, %0d requests issued, %0d answered", dut.entry_used, issued,
             answered);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      dump_state();
      $fatal(1, "watchdog: test did not finish");
    end
    if (rst_n && events.dram_error) dram_error_pulses++;
    if (rst_n && check_caps) begin
      for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
        if (dom_cfg[domain].mshr_cap != 0 &&
            int'(dut.domain_mshrs[domain]) > int'(dom_cfg[domain].mshr_cap)) begin
          $error("domain %0d holds %0d MSHRs over its cap %0d", domain, dut.domain_mshrs[domain],
                 dom_cfg[domain].mshr_cap);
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
      if (dram_line(line) !== flat[line])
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
    while (!(dut.clean_go && dut.clean_set != '0)) begin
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
    foreach (flat[line]) flat[line] = dram_line(line);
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
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 60;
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
    cycle = 0;
    issued = 0;
    answered = 0;
    dram_error_pulses = 0;
    injected_errors = 0;
    generating = 1'b0;
    clean_req = 1'b0;
    glb_cfg = '0;
    for (int client = 0; client < Clients; client++) begin
      req[client] = '0;
      next_id[client] = 0;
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
      default: $fatal(1, "unknown test %s", test);
    endcase

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    check_sweep();

    if (measure) begin
      measure_hits();
    end else begin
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
    if (clean_percent != 0) restart_clean();
    clean_and_compare();
    $display("%0d requests answered, %0d cycles", answered, cycle);
    if (answered == 0) $error("no request answered");
    $display("TEST PASSED");
    $finish;
  end

endmodule
