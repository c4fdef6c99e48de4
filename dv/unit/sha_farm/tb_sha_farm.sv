// Unit testbench of the SHA farm, with digests checked against libcrypto

module tb_sha_farm;
  import cbg_pkg::*;
  import cbg_sha_dpi_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgFull;
  localparam int unsigned NumEngines = Cfg.NumEngines;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumNs = Cfg.NumNs;
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned ChunkCycles = 4225;
  localparam int unsigned ChunkSlack = 4;
  localparam int unsigned ChunkBytes = 4096;
  localparam int unsigned DigestWords = 8;
  localparam int unsigned FairNs = 4;

  typedef bit [ChunkBytes*8-1:0] chunk_t;
  typedef bit [LineW-1:0] line_bits_t;
  typedef bit [511:0] salt_t;
  typedef bit [DigestW-1:0] digest_bits_t;

  // A chunk waiting to be prepared: random data, or the shared chunk
  typedef struct {
    int unsigned ns;
    bit          common;
  } order_t;

  typedef struct {
    line_bits_t      data;
    longint unsigned due;
  } cb_pending_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Farm ports
  logic       req_valid = 1'b0;
  logic       req_ready;
  sha_req_t   req;
  logic       rsp_valid;
  logic       rsp_ready;
  sha_rsp_t   rsp;
  logic       cb_rd_valid;
  logic       cb_rd_ready;
  cb_rd_req_t cb_rd;
  logic       cb_rd_rsp_valid;
  cb_rd_rsp_t cb_rd_rsp;
  logic       tbl_wr_valid = 1'b0;
  tbl_wr_t    tbl_wr;
  ns_cfg_t    ns_cfg              [     NumNs];
  dom_cfg_t   dom_cfg             [NumDomains];
  logic       idle;

  cbg_sha_farm #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp            (rsp),
      .cb_rd_valid    (cb_rd_valid),
      .cb_rd_ready    (cb_rd_ready),
      .cb_rd          (cb_rd),
      .cb_rd_rsp_valid(cb_rd_rsp_valid),
      .cb_rd_rsp      (cb_rd_rsp),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr         (tbl_wr),
      .ns_cfg         (ns_cfg),
      .dom_cfg        (dom_cfg),
      .idle           (idle)
  );

  // Knobs
  string                            test_name;
  int unsigned                      seed = 1;
  int unsigned                      req_gap_pct = 20;
  int unsigned                      rsp_ready_pct = 100;
  int unsigned                      cb_ready_pct = 100;
  int unsigned                      lat_min = 2;
  int unsigned                      lat_max = 30;
  longint unsigned                  max_cycles = 400_000;
  bit                               rsp_hold = 1'b0;

  // Scoreboard
  longint unsigned                  cycle = 0;
  salt_t                            salts                  [NumDomains];
  int unsigned                      ns_domain              [     NumNs];
  digest_bits_t                     expected               [   NumTags];
  int unsigned                      tag_ns                 [   NumTags];
  bit                               tag_busy               [   NumTags];
  int unsigned                      free_tags              [         $];
  order_t                           orders                 [         $];
  chunk_t                           common_chunk;
  int unsigned                      outstanding = 0;
  int unsigned                      ns_outstanding         [     NumNs];
  int unsigned                      accepted = 0;
  int unsigned                      answered = 0;
  int unsigned                      checked = 0;
  bit                               window_on = 1'b0;
  int unsigned                      window_done = 0;
  int unsigned                      ns_window_done         [     NumNs];

  // Chunk-buffer model, where buffer n belongs to tag n
  line_bits_t                       cb_mem                 [   NumTags] [LinesPerChunk];
  cb_pending_t                      cb_queue               [         $];
  longint unsigned                  cb_last_due = 0;

  // Requests and table writes ready for their ports
  sha_req_t                         req_queue              [         $];
  tbl_wr_t                          tbl_queue              [         $];

  // Engine probes. An engine is productive in a round or a feed-forward
  // that completes, and not while it waits for a line or a free result slot.
  logic            [NumEngines-1:0] active_vector;
  logic            [NumEngines-1:0] productive_vector;
  longint unsigned                  engine_active          [NumEngines];
  longint unsigned                  engine_last_finish     [NumEngines];
  longint unsigned                  interval_min = '1;
  longint unsigned                  interval_max = 0;
  int unsigned                      interval_count = 0;
  bit                               all_active_seen = 1'b0;

  // Fairness set-up
  int unsigned                      fair_ns_weight         [    FairNs];
  int unsigned                      fair_domain            [    FairNs];
  int unsigned                      fair_dom_weight        [    FairNs];

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Chunk preparation: data into the buffer model, digest from libcrypto
  initial begin
    forever begin
      order_t       order;
      int unsigned  index;
      int unsigned  tag;
      chunk_t       chunk;
      digest_bits_t digest;
      sha_req_t     request;
      while ((orders.size() == 0) || (free_tags.size() == 0)) @(posedge clk);
      order = orders.pop_front();
      index = $urandom_range(free_tags.size() - 1);
      tag   = free_tags[index];
      free_tags.delete(index);
      if (order.common) begin
        chunk = common_chunk;
      end else begin
        for (int w = 0; w < int'(ChunkBytes / 4); w++) chunk[32*w+:32] = $urandom();
      end
      for (int line = 0; line < int'(LinesPerChunk); line++) begin
        cb_mem[tag][line] = chunk[LineW*line+:LineW];
      end
      cbg_sha256_salted(salts[ns_domain[order.ns]], chunk, digest);
      expected[tag]  = digest;
      tag_ns[tag]    = order.ns;
      tag_busy[tag]  = 1'b1;
      request.tag    = tag_t'(tag);
      request.buf_id = buf_id_t'(tag);
      request.ns     = ns_t'(order.ns);
      request.domain = dom_t'(ns_domain[order.ns]);
      req_queue.push_back(request);
    end
  end

  // Requests. The driver keeps presenting during reset, which must not take them.
  always @(posedge clk) begin
    if (req_valid && req_ready) req_valid <= 1'b0;
    if ((!req_valid || req_ready) && (req_queue.size() != 0) && ($urandom_range(
            99
        ) >= req_gap_pct)) begin
      req       <= req_queue.pop_front();
      req_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    tbl_wr_valid <= tbl_queue.size() != 0;
    if (tbl_queue.size() != 0) tbl_wr <= tbl_queue.pop_front();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_ready <= 1'b0;
    else rsp_ready <= !rsp_hold && ($urandom_range(99) < rsp_ready_pct);
  end

  // Handshakes and digest check
  always @(posedge clk) begin
    if (!rst_n) begin
      if (req_ready) $error("request port ready in reset");
    end else begin
      if (idle && (accepted != answered)) begin
        $error("idle with %0d requests unanswered", accepted - answered);
      end
      if (req_valid && req_ready) accepted++;
      if (rsp_valid && rsp_ready) begin
        if (!tag_busy[rsp.tag]) begin
          $error("digest for tag %0d, which is not in the farm", rsp.tag);
        end else if (rsp.digest !== expected[rsp.tag]) begin
          for (int t = 0; t < int'(NumTags); t++) begin
            if (tag_busy[t] && (rsp.digest == expected[t]))
              $display("digest belongs to tag %0d", t);
          end
          $error("tag %0d: digest %h, libcrypto %h", rsp.tag, rsp.digest, expected[rsp.tag]);
        end else begin
          checked++;
        end
        answered++;
        if (window_on) begin
          window_done++;
          ns_window_done[tag_ns[rsp.tag]]++;
        end
        release_tag(int'(rsp.tag));
      end
    end
  end

  // Chunk buffer: in-order reads with random latency and acceptance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cb_rd_ready     <= 1'b0;
      cb_rd_rsp_valid <= 1'b0;
      cb_rd_rsp       <= '0;
      cb_queue.delete();
      cb_last_due = 0;
    end else begin
      if (cb_rd_valid && cb_rd_ready) begin
        cb_pending_t     entry;
        longint unsigned due;
        if (!tag_busy[cb_rd.buf_id]) begin
          $error("line read from buffer %0d, which holds no chunk", cb_rd.buf_id);
        end
        due = cycle + longint'($urandom_range(lat_max, lat_min));
        if (due <= cb_last_due) due = cb_last_due + 1;
        cb_last_due = due;
        entry.data  = cb_mem[cb_rd.buf_id][cb_rd.line];
        entry.due   = due;
        cb_queue.push_back(entry);
      end
      cb_rd_ready <= $urandom_range(99) < cb_ready_pct;
      if ((cb_queue.size() != 0) && (cb_queue[0].due <= cycle)) begin
        cb_rd_rsp_valid <= 1'b1;
        cb_rd_rsp.data  <= cb_queue.pop_front().data;
      end else begin
        cb_rd_rsp_valid <= 1'b0;
        cb_rd_rsp       <= 'x;
      end
    end
  end

  // Engine occupancy and time between digests
  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_probe
    assign active_vector[i] = u_dut.g_engine[i].u_engine.active;
    assign productive_vector[i] = u_dut.g_engine[i].u_engine.step
        || u_dut.g_engine[i].u_engine.load_block || u_dut.g_engine[i].u_engine.finish;

    always @(posedge clk) begin
      if (rst_n && window_on && productive_vector[i]) engine_active[i] <= engine_active[i] + 1;
      if (rst_n && u_dut.g_engine[i].u_engine.finish) begin
        if (window_on && (engine_last_finish[i] != 0))
          record_interval(cycle - engine_last_finish[i]);
        engine_last_finish[i] <= cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_dispatch.pending && (active_vector == '1)) all_active_seen = 1'b1;
  end

  function automatic void record_interval(longint unsigned interval);
    if (interval < interval_min) interval_min = interval;
    if (interval > interval_max) interval_max = interval;
    interval_count++;
  endfunction

  // Scoreboard helpers
  function automatic void submit(int unsigned ns, bit common = 1'b0);
    order_t order;
    order.ns     = ns;
    order.common = common;
    orders.push_back(order);
    outstanding++;
    ns_outstanding[ns]++;
  endfunction

  function automatic void release_tag(int tag);
    tag_busy[tag] = 1'b0;
    outstanding--;
    ns_outstanding[tag_ns[tag]]--;
    free_tags.push_back(tag);
  endfunction

  function automatic salt_t random_salt();
    salt_t salt;
    for (int w = 0; w < 16; w++) salt[32*w+:32] = $urandom();
    return salt;
  endfunction

  function automatic void new_common_chunk();
    for (int w = 0; w < int'(ChunkBytes / 4); w++) common_chunk[32*w+:32] = $urandom();
  endfunction

  // Reset drops everything in flight. Inside a test it starts on a falling
  // clock edge, away from the testbench's clocked processes.
  task automatic start_reset();
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_queue.delete();
    for (int t = 0; t < int'(NumTags); t++) begin
      if (tag_busy[t]) release_tag(t);
    end
    accepted = 0;
    answered = 0;
  endtask

  // Midstate of a domain through the table write port
  function automatic void queue_salt(int unsigned domain, salt_t salt);
    bit [255:0] midstate;
    tbl_wr_t    write;
    salts[domain] = salt;
    cbg_sha256_midstate(salt, midstate);
    for (int w = 0; w < int'(DigestWords); w++) begin
      write.table_id = TblMidstate;
      write.index    = 8'(domain);
      write.word     = 4'(w);
      write.data     = midstate[32*(DigestWords-1-w)+:32];
      tbl_queue.push_back(write);
    end
  endfunction

  task automatic wait_table();
    while (tbl_queue.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic write_salt(int unsigned domain, salt_t salt);
    queue_salt(domain, salt);
    wait_table();
  endtask

  task automatic write_all_salts();
    for (int d = 0; d < int'(NumDomains); d++) write_salt(d, random_salt());
  endtask

  task automatic drain();
    while ((outstanding != 0) || (orders.size() != 0) || (req_queue.size() != 0)) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!idle) $error("farm not idle after every digest came back");
  endtask

  // Namespace n in domain n mod 16, every weight 1
  function automatic void default_config();
    for (int n = 0; n < int'(NumNs); n++) begin
      ns_domain[n]         = n % NumDomains;
      ns_cfg[n]            = '0;
      ns_cfg[n].enabled    = 1'b1;
      ns_cfg[n].domain     = dom_t'(ns_domain[n]);
      ns_cfg[n].sha_weight = 8'd1;
    end
    for (int d = 0; d < int'(NumDomains); d++) begin
      dom_cfg[d]            = '0;
      dom_cfg[d].sha_weight = 8'd1;
    end
  endfunction

  // Tests

  task automatic test_random_digest();
    int unsigned chunks = 64;
    void'($value$plusargs("chunks=%d", chunks));
    write_all_salts();
    for (int c = 0; c < int'(chunks); c++) begin
      submit($urandom_range(NumNs - 1));
      if ($urandom_range(3) == 0) repeat ($urandom_range(400)) @(posedge clk);
    end
    drain();
  endtask

  // Every engine busy with back-to-back chunks
  task automatic test_back_to_back();
    int unsigned     per_engine = 6;
    int unsigned     window = 4 * ChunkCycles;
    longint unsigned active_total;
    real             occupancy;
    real             bytes_per_cycle;
    void'($value$plusargs("per_engine=%d", per_engine));
    write_all_salts();
    for (int c = 0; c < int'(per_engine * NumEngines); c++) submit($urandom_range(NumNs - 1));
    // Half a chunk after the last engine starts, so every engine finishes
    // exactly four chunks inside the window
    wait (all_active_seen);
    repeat (ChunkCycles / 2) @(posedge clk);
    window_on = 1'b1;
    repeat (window) @(posedge clk);
    window_on = 1'b0;
    if (!u_dut.u_dispatch.pending) $error("queue ran dry inside the window");
    active_total = 0;
    for (int i = 0; i < int'(NumEngines); i++) active_total += engine_active[i];
    occupancy = real'(active_total) / (real'(window) * real'(NumEngines));
    bytes_per_cycle = real'(window_done) * real'(ChunkBytes) / real'(window);
    $display("back_to_back: %0d engines, occupancy %0.2f%%, %0.2f bytes per cycle over %0d cycles",
             NumEngines, 100.0 * occupancy, bytes_per_cycle, window);
    $display("back_to_back: %0d chunk intervals, cycles per chunk per engine %0d to %0d",
             interval_count, interval_min, interval_max);
    if (interval_count < NumEngines) $error("too few chunk intervals measured");
    if (interval_min < longint'(ChunkCycles)) begin
      $error("chunk finished in under %0d cycles", ChunkCycles);
    end
    if (interval_max > longint'(ChunkCycles) + longint'(ChunkSlack)) begin
      $error("engine idled between chunks: %0d cycles per chunk", interval_max);
    end
    if (occupancy < 0.99) $error("engine occupancy %0.2f%% under 99%%", 100.0 * occupancy);
    drain();
  endtask

  // Domains with their own salts, including one chunk hashed in every domain
  task automatic test_domains();
    digest_bits_t first;
    digest_bits_t other;
    write_all_salts();
    new_common_chunk();
    cbg_sha256_salted(salts[0], common_chunk, first);
    cbg_sha256_salted(salts[1], common_chunk, other);
    if (first == other) $error("two salts gave one digest");
    for (int round = 0; round < 3; round++) begin
      new_common_chunk();
      for (int n = 0; n < int'(NumNs); n++) submit(n, 1'b1);
      for (int c = 0; c < 16; c++) submit($urandom_range(NumNs - 1));
      drain();

      // New salts for the even domains, then domain 0 changes while odd ones hash
      for (int d = 0; d < int'(NumDomains); d += 2) write_salt(d, random_salt());
      for (int c = 0; c < 8; c++) submit(2 * $urandom_range(NumNs / 2 - 1) + 1);
      write_salt(0, random_salt());
      submit(0, 1'b1);
      drain();
    end
  endtask

  `include "cbg_drr_share.svh"

  // Saturated namespaces share the engines by their weights
  task automatic test_fairness();
    int unsigned window = 100_000;
    int unsigned cap = NumTags / FairNs - 4;
    bit          feeding;
    void'($value$plusargs("window=%d", window));
    max_cycles = longint'(window) + 20 * ChunkCycles;
    for (int n = 0; n < int'(FairNs); n++) begin
      ns_domain[n] = fair_domain[n];
      ns_cfg[n].domain = dom_t'(fair_domain[n]);
      ns_cfg[n].sha_weight = 8'(fair_ns_weight[n]);
      dom_cfg[fair_domain[n]].sha_weight = 8'(fair_dom_weight[n]);
    end
    write_all_salts();
    feeding = 1'b1;
    fork
      while (feeding) begin
        for (int n = 0; n < int'(FairNs); n++) begin
          if (ns_outstanding[n] < cap) submit(n);
        end
        @(posedge clk);
      end
      begin
        wait (all_active_seen);
        repeat (2 * ChunkCycles) @(posedge clk);
        window_on = 1'b1;
        repeat (window) @(posedge clk);
        window_on = 1'b0;
        feeding   = 1'b0;
      end
    join

    check_drr_shares(test_name, fair_domain, fair_ns_weight, fair_dom_weight, ns_window_done,
                     window_done);
    drain();
  endtask

  // Digests held back by the consumer stall the engines without loss
  task automatic test_backpressure();
    rsp_ready_pct = 10;
    cb_ready_pct  = 50;
    write_all_salts();
    for (int c = 0; c < int'(2 * NumEngines); c++) submit($urandom_range(NumNs - 1));
    rsp_hold = 1'b1;
    repeat (3 * ChunkCycles) @(posedge clk);
    if (rsp_valid !== 1'b1) $error("no digest waiting at a stalled response port");
    rsp_hold = 1'b0;
    for (int c = 0; c < int'(NumEngines); c++) submit($urandom_range(NumNs - 1));
    drain();
  endtask

  // Reset in mid-traffic with a request waiting at the port, then table
  // writes and requests from the first cycle after reset
  task automatic test_reset();
    write_all_salts();
    for (int c = 0; c < int'(2 * NumEngines); c++) submit($urandom_range(NumNs - 1));
    repeat ($urandom_range(3 * ChunkCycles, ChunkCycles / 2)) @(posedge clk);
    @(negedge clk);
    start_reset();
    req_gap_pct = 0;
    repeat (2) @(posedge clk);
    submit(1);
    repeat (2) @(posedge clk);
    queue_salt(0, random_salt());
    @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < int'(NumEngines); c++) submit(2 * $urandom_range(NumNs / 2 - 1) + 1);
    wait_table();
    submit(0);
    drain();

    // Reset while idle
    @(negedge clk);
    start_reset();
    @(posedge clk);
    submit(0);
    rst_n <= 1'b1;
    write_salt(2, random_salt());
    submit(2);
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_digest";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("req_gap_pct=%d", req_gap_pct));
    void'($value$plusargs("rsp_ready_pct=%d", rsp_ready_pct));
    void'($value$plusargs("cb_ready_pct=%d", cb_ready_pct));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("tb_sha_farm: test %s, seed %0d", test_name, seed);

    for (int t = 0; t < int'(NumTags); t++) free_tags.push_back(t);
    default_config();
    #1 start_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "random_digest": test_random_digest();
      "back_to_back":  test_back_to_back();
      "domains":       test_domains();
      "drr_ns": begin
        fair_ns_weight  = '{8, 4, 2, 1};
        fair_domain     = '{0, 0, 0, 0};
        fair_dom_weight = '{1, 1, 1, 1};
      end
      "drr_domain": begin
        fair_ns_weight  = '{1, 1, 1, 1};
        fair_domain     = '{3, 5, 9, 14};
        fair_dom_weight = '{8, 4, 2, 1};
      end
      "drr_mixed": begin
        fair_ns_weight  = '{3, 1, 3, 1};
        fair_domain     = '{2, 2, 7, 7};
        fair_dom_weight = '{1, 1, 3, 3};
      end
      "backpressure":  test_backpressure();
      "reset":         test_reset();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase
    if (test_name.substr(0, 3) == "drr_") test_fairness();

    if (checked == 0) $error("no digest was checked");
    $display("tb_sha_farm: %0d digests checked against libcrypto in %0d cycles", checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
