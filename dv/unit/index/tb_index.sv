// Unit testbench of the fingerprint index against a bucket and overflow model
module tb_index;

  import cbg_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgLayout;
  localparam int OverflowSlots = Cfg.OverflowEntries;
  localparam int WatchdogCycles = 3_000_000;
  localparam dram_addr_t IndexBase = 40'h10_0000;

  logic clk;
  logic rst_n;
  glb_cfg_t glb_cfg;
  logic tbl_wr_valid;
  tbl_wr_t tbl_wr;
  logic req_valid;
  logic req_ready;
  idx_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  idx_rsp_t rsp;
  logic mc_req_valid;
  logic mc_req_ready;
  mc_req_t mc_req;
  logic mc_rsp_valid;
  logic mc_rsp_ready;
  mc_rsp_t mc_rsp;
  event_t events;

  cbg_index #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp(rsp),
      .mc_req_valid(mc_req_valid),
      .mc_req_ready(mc_req_ready),
      .mc_req(mc_req),
      .mc_rsp_valid(mc_rsp_valid),
      .mc_rsp_ready(mc_rsp_ready),
      .mc_rsp(mc_rsp),
      .events(events)
  );

  tb_line_memory u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(mc_req_valid),
      .req_ready(mc_req_ready),
      .req(mc_req),
      .rsp_valid(mc_rsp_valid),
      .rsp_ready(mc_rsp_ready),
      .rsp(mc_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic    valid;
    dom_t    domain;
    block_t  block;
    digest_t digest;
  } entry_t;

  localparam int MaxBuckets = 4096;

  // Loop bound kept in a variable, so that the simulator does not unroll the
  // model's loops over the overflow store into every caller
  int     overflow_slots = OverflowSlots;

  entry_t model_bucket                   [ MaxBuckets*4];
  entry_t model_overflow                 [OverflowSlots];
  int     log2_buckets;

  typedef struct {
    idx_op_e     op;
    idx_result_e result;
    dom_t        domain;
    digest_t     digest;
    block_t      block;
    index_loc_t  loc;
  } expect_t;

  expect_t expected               [256];
  bit      in_flight              [256];
  int      outstanding = 0;
  int      max_outstanding = 0;
  int      responses = 0;
  int      errors = 0;
  int      not_indexed = 0;
  int      table_full_events = 0;
  int      result_seen            [  8];
  int      overflow_inserts = 0;
  int      rsp_ready_percent = 80;
  string   test_name;
  int      seed;
  int      next_tag = 0;
  longint  cycle = 0;
  longint  accept_cycle           [256];
  longint  worst_latency = 0;

  digest_t key_digest             [  $];
  dom_t    key_domain             [  $];

  function automatic int bucket_of(input digest_t digest, input bit second);
    longint mask = (longint'(1) << log2_buckets) - 1;
    return second ? int'(longint'(digest[63:32]) & mask) : int'(longint'(digest[31:0]) & mask);
  endfunction

  function automatic entry_t read_slot(input index_loc_t loc);
    entry_t entry = '0;
    if (loc.kind == LocBucket) begin
      entry = model_bucket[int'(loc.bucket)*4+int'(loc.slot[1:0])];
    end else if (loc.kind == LocOverflow) begin
      entry = model_overflow[loc.slot];
    end
    return entry;
  endfunction

  function automatic void write_slot(input index_loc_t loc, input entry_t entry);
    if (loc.kind == LocBucket) begin
      model_bucket[int'(loc.bucket)*4+int'(loc.slot[1:0])] = entry;
    end else if (loc.kind == LocOverflow) begin
      model_overflow[loc.slot] = entry;
    end
  endfunction

  function automatic int bucket_load(input int bucket);
    int load = 0;
    for (int slot = 0; slot < 4; slot++) load += int'(model_bucket[bucket*4+slot].valid);
    return load;
  endfunction

  // Where a (domain, digest) is held, or kind none
  function automatic index_loc_t find_key(input dom_t domain, input digest_t digest);
    index_loc_t loc = '0;
    for (int choice = 0; choice < 2; choice++) begin
      int bucket = bucket_of(digest, choice[0]);
      for (int slot = 0; slot < 4; slot++) begin
        index_loc_t candidate = '{kind: LocBucket, bucket: 30'(bucket), slot: 6'(slot)};
        entry_t entry = read_slot(candidate);
        if (loc.kind == LocNone && entry.valid && entry.domain == domain && entry.digest == digest)
          loc = candidate;
      end
    end
    for (int slot = 0; slot < overflow_slots; slot++) begin
      entry_t entry = model_overflow[slot];
      if (loc.kind == LocNone && entry.valid && entry.domain == domain && entry.digest == digest)
        loc = '{kind: LocOverflow, bucket: '0, slot: 6'(slot)};
    end
    return loc;
  endfunction

  // Whether one of the eight candidate lines of a digest cannot be read
  function automatic bit key_read_fails(input digest_t digest);
    bit fails = 1'b0;
    for (int choice = 0; choice < 2; choice++) begin
      for (int slot = 0; slot < 4; slot++) begin
        index_loc_t loc = '{
            kind: LocBucket,
            bucket: 30'(bucket_of(digest, choice[0])),
            slot: 6'(slot)
        };
        fails |= u_mem.line_fails(loc_addr(loc), 1'b0);
      end
    end
    return fails;
  endfunction

  // The model update is a class method because Verilator copies a module
  // function into every caller. Inlined into each call of send, with the
  // searches it makes, it took the test sequences' C++ minutes to compile.
  class model_updater;
    function void apply(input idx_req_t request);
      expect_t    answer;
      index_loc_t loc;
      entry_t     entry;
      bit         bucket_read_fails;
      bucket_read_fails = (request.loc.kind == LocBucket) &&
          u_mem.line_fails(loc_addr(request.loc), 1'b0);
      answer.op = request.op;
      answer.result = IdxMiss;
      answer.domain = request.domain;
      answer.digest = request.digest;
      answer.block = request.block;
      answer.loc = request.loc;
      case (request.op)
        IdxLookup: begin
          loc = find_key(request.domain, request.digest);
          if (key_read_fails(request.digest)) begin
            answer.result = IdxError;
          end else if (loc.kind != LocNone) begin
            answer.result = IdxHit;
            answer.block = read_slot(loc).block;
            answer.loc = loc;
          end
        end
        IdxUpsert: begin
          entry = '{
              valid: 1'b1,
              domain: request.domain,
              block: request.block,
              digest: request.digest
          };
          loc = find_key(request.domain, request.digest);
          if (loc.kind == LocNone) begin
            int bucket0 = bucket_of(request.digest, 1'b0);
            int bucket1 = bucket_of(request.digest, 1'b1);
            int chosen = (bucket_load(bucket1) < bucket_load(bucket0)) ? bucket1 : bucket0;
            for (int slot = 3; slot >= 0; slot--) begin
              index_loc_t candidate = '{kind: LocBucket, bucket: 30'(chosen), slot: 6'(slot)};
              if (!read_slot(candidate).valid) loc = candidate;
            end
            if (loc.kind == LocNone) begin
              for (int slot = overflow_slots - 1; slot >= 0; slot--) begin
                if (!model_overflow[slot].valid)
                  loc = '{kind: LocOverflow, bucket: '0, slot: 6'(slot)};
              end
            end
          end
          if (key_read_fails(
                  request.digest
              ) || (loc.kind != LocNone && u_mem.line_fails(
                  loc_addr(loc), 1'b1
              ))) begin
            answer.result = IdxError;
          end else if (loc.kind == LocNone) begin
            answer.result = IdxNotIndexed;
            not_indexed++;
          end else begin
            answer.result = IdxDone;
            if (loc.kind == LocOverflow && !read_slot(loc).valid) overflow_inserts++;
            write_slot(loc, entry);
          end
          answer.loc = loc;
        end
        IdxReadLoc: begin
          entry = read_slot(request.loc);
          if (bucket_read_fails) begin
            answer.result = IdxError;
          end else if (entry.valid) begin
            answer.result = IdxDone;
            answer.domain = entry.domain;
            answer.digest = entry.digest;
            answer.block  = entry.block;
          end
        end
        default: begin
          entry = read_slot(request.loc);
          if (bucket_read_fails) begin
            answer.result = IdxError;
          end else if (entry.valid && entry.block == request.block && u_mem.line_fails(
                  loc_addr(request.loc), 1'b1
              )) begin
            answer.result = IdxError;
          end else if (entry.valid && entry.block == request.block) begin
            answer.result = IdxDone;
            entry.valid   = 1'b0;
            write_slot(request.loc, entry);
          end
        end
      endcase
      expected[request.tag] = answer;
    endfunction
  endclass

  model_updater updater = new();

  // ---------------------------------------------------------------------------
  // Response check
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (rst_n && events.table_full) table_full_events++;
    if (rst_n && rsp_valid && rsp_ready) begin
      expect_t answer;
      answer = expected[rsp.tag];
      if (!in_flight[rsp.tag]) begin
        $error("response for tag %0d that is not in flight", rsp.tag);
        errors++;
      end
      if (rsp.result != answer.result) begin
        $error("tag %0d op %s: result %s, expected %s", rsp.tag, answer.op.name(),
               rsp.result.name(), answer.result.name());
        errors++;
      end else if (answer.result == IdxHit && (rsp.block != answer.block || rsp.loc != answer.loc))
      begin
        $error("tag %0d hit: block %0d loc %h, expected %0d loc %h", rsp.tag, rsp.block, rsp.loc,
               answer.block, answer.loc);
        errors++;
      end else if (answer.result == IdxDone && answer.op == IdxUpsert && rsp.loc != answer.loc) begin
        $error("tag %0d upsert: loc %h, expected %h", rsp.tag, rsp.loc, answer.loc);
        errors++;
      end else if (answer.result == IdxDone && answer.op == IdxReadLoc &&
                   (rsp.block != answer.block || rsp.domain != answer.domain ||
                    rsp.digest != answer.digest)) begin
        $error("tag %0d read of loc: entry differs", rsp.tag);
        errors++;
      end
      result_seen[rsp.result]++;
      if (cycle - accept_cycle[rsp.tag] > worst_latency)
        worst_latency = cycle - accept_cycle[rsp.tag];
      in_flight[rsp.tag] = 1'b0;
      outstanding--;
      responses++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_ready <= 1'b0;
    else rsp_ready <= $urandom_range(99) < rsp_ready_percent;
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  task automatic send(input idx_req_t request, input bit must_accept = 1'b0);
    int tag;
    while (outstanding >= 16 || in_flight[next_tag]) @(posedge clk);
    tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    request.tag = tag_t'(tag);

    // Drive and sample away from the rising edge
    @(negedge clk);
    req = request;
    req_valid = 1'b1;
    #1;
    if (must_accept && !req_ready) begin
      $error("lookup had to wait at the request port");
      errors++;
    end
    while (!req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    updater.apply(request);
    in_flight[tag] = 1'b1;
    accept_cycle[tag] = cycle;
    outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    req_valid <= 1'b0;
  endtask

  task automatic drain();
    int cycles = 0;
    while (outstanding != 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > 100_000) $fatal(1, "responses missing: %0d outstanding", outstanding);
    end
    repeat (10) @(posedge clk);
  endtask

  // Keys whose two buckets are 0 and 1 when k is 1, so every writer meets every other
  task automatic make_keys(input int count, input bit colliding);
    key_digest.delete();
    key_domain.delete();
    for (int index = 0; index < count; index++) begin
      digest_t digest;
      for (int word = 0; word < 8; word++) digest[32*word+:32] = $urandom;
      if (colliding) begin
        digest[0]  = 1'b0;
        digest[32] = 1'b1;
      end
      key_digest.push_back(digest);
      key_domain.push_back(dom_t'($urandom_range(2)));
    end
  endtask

  function automatic idx_req_t key_req(input idx_op_e op, input int key);
    idx_req_t request = '0;
    request.op = op;
    request.digest = key_digest[key];
    request.domain = key_domain[key];
    request.block = block_t'($urandom_range(1000));
    return request;
  endfunction

  // A location that holds a key now, or an arbitrary one
  function automatic index_loc_t pick_loc(input bit overflow);
    index_loc_t loc;
    if (overflow) begin
      loc = '{kind: LocOverflow, bucket: '0, slot: 6'($urandom_range(OverflowSlots - 1))};
    end else begin
      int key = $urandom_range(key_digest.size() - 1);
      loc = find_key(key_domain[key], key_digest[key]);
      if (loc.kind != LocBucket) begin
        loc = '{
            kind: LocBucket,
            bucket: 30'($urandom_range((1 << log2_buckets) - 1)),
            slot: 6'($urandom_range(3))
        };
      end
    end
    return loc;
  endfunction

  task automatic random_ops(input int count, input bit overflow_ops);
    for (int index = 0; index < count; index++) begin
      int pick = $urandom_range(99);
      int key = $urandom_range(key_digest.size() - 1);
      idx_req_t request;
      if (pick < 35) begin
        request = key_req(IdxLookup, key);
      end else if (pick < 75) begin
        request = key_req(IdxUpsert, key);
      end else begin
        // Overflow slots take no bucket lock, so they are read and deleted while idle
        bit overflow = overflow_ops && ($urandom_range(2) == 0);
        request = key_req((pick < 85) ? IdxReadLoc : IdxDelete, key);
        request.loc = pick_loc(overflow);
        if ($urandom_range(1) == 0) request.block = read_slot(request.loc).block;
        if (overflow) drain();
      end
      send(request);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Images
  // ---------------------------------------------------------------------------

  function automatic dram_addr_t loc_addr(input index_loc_t loc);
    if (loc.kind == LocOverflow) begin
      return IndexBase + (dram_addr_t'(1) << (log2_buckets + 8)) + dram_addr_t'(loc.slot) * 64;
    end
    return IndexBase + dram_addr_t'(loc.bucket) * 256 + dram_addr_t'(loc.slot) * 64;
  endfunction

  task automatic check_images();
    for (int bucket = 0; bucket < (1 << log2_buckets); bucket++) begin
      for (int slot = 0; slot < 4; slot++) begin
        index_loc_t loc = '{kind: LocBucket, bucket: 30'(bucket), slot: 6'(slot)};
        entry_t model = read_slot(loc);
        entry_t image = entry_t'(u_mem.read_line(loc_addr(loc)) [300:0]);
        if (image.valid != model.valid || (model.valid && image != model)) begin
          $error("bucket %0d entry %0d differs from the model", bucket, slot);
          errors++;
        end
      end
    end
    for (int slot = 0; slot < overflow_slots; slot++) begin
      index_loc_t loc = '{kind: LocOverflow, bucket: '0, slot: 6'(slot)};
      entry_t model = model_overflow[slot];
      entry_t image = entry_t'(u_mem.read_line(loc_addr(loc)) [300:0]);
      if (image.valid != model.valid || (model.valid && image != model)) begin
        $error("overflow mirror %0d differs from the model", slot);
        errors++;
      end
    end
  endtask

  // Every known key is looked up and must be found where the model has it
  task automatic lookup_all();
    for (int key = 0; key < key_digest.size(); key++) send(key_req(IdxLookup, key));
    drain();
  endtask

  task automatic enable_index();
    @(negedge clk);
    glb_cfg.enable = 1'b0;
    repeat (3) @(negedge clk);
    glb_cfg.enable = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_random();
    log2_buckets = 4;
    glb_cfg.index_log2_buckets = 5'(log2_buckets);
    enable_index();
    make_keys(28, 1'b0);
    random_ops(3000, 1'b0);
    drain();
    lookup_all();
  endtask

  task automatic test_collide();
    log2_buckets = 1;
    glb_cfg.index_log2_buckets = 5'(log2_buckets);
    enable_index();
    make_keys(90, 1'b1);
    for (int key = 0; key < key_digest.size(); key++) send(key_req(IdxUpsert, key));
    random_ops(2000, 1'b1);
    drain();
    lookup_all();
    if (not_indexed == 0 || overflow_inserts == 0) begin
      $error("collisions never reached the overflow store and table full");
      errors++;
    end
  endtask

  // Overflow store filled, the unit reset alone, then every key found again
  task automatic test_reload();
    log2_buckets = 1;
    glb_cfg.index_log2_buckets = 5'(log2_buckets);
    enable_index();
    make_keys(60, 1'b1);
    for (int key = 0; key < key_digest.size(); key++) send(key_req(IdxUpsert, key));
    random_ops(300, 1'b1);
    drain();
    @(negedge clk);
    rst_n = 1'b0;
    glb_cfg.enable = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    glb_cfg.enable = 1'b1;
    lookup_all();
    random_ops(300, 1'b1);
    drain();
  endtask

  // The first key that the model holds nowhere
  function automatic int first_refused_key();
    for (int key = 0; key < key_digest.size(); key++) begin
      if (find_key(key_domain[key], key_digest[key]).kind == LocNone) return key;
    end
    return -1;
  endfunction

  // Buckets and overflow store filled, upserts refused, and room made by deletes
  task automatic test_full();
    index_loc_t loc;
    int         refused_key;
    int         entries;
    log2_buckets = 1;
    glb_cfg.index_log2_buckets = 5'(log2_buckets);
    enable_index();

    // Every key has both buckets, so upserts decide in acceptance order
    make_keys(100, 1'b1);
    for (int key = 0; key < key_digest.size(); key++) send(key_req(IdxUpsert, key));
    drain();
    entries = 0;
    for (int slot = 0; slot < 8; slot++) entries += int'(model_bucket[slot].valid);
    for (int slot = 0; slot < overflow_slots; slot++) entries += int'(model_overflow[slot].valid);
    if (entries != 8 + OverflowSlots || not_indexed == 0) begin
      $error("index holds %0d entries after %0d refusals, expected a full index", entries,
             not_indexed);
      errors++;
    end

    // One overflow entry and one bucket entry deleted, then two refused keys retried
    refused_key = first_refused_key();
    for (int round = 0; round < 2; round++) begin
      idx_req_t request;
      if (round == 0) begin
        loc = '{kind: LocOverflow, bucket: '0, slot: 6'($urandom_range(OverflowSlots - 1))};
      end else begin
        loc = '{
            kind: LocBucket,
            bucket: 30'(bucket_of(key_digest[refused_key], 1'b0)),
            slot: 6'($urandom_range(3))
        };
      end
      request = key_req(IdxDelete, 0);
      request.loc = loc;
      request.block = read_slot(loc).block;
      send(request);
      drain();
      send(key_req(IdxUpsert, refused_key));
      drain();
      if (find_key(key_domain[refused_key], key_digest[refused_key]).kind == LocNone) begin
        $error("a delete did not make room for key %0d", refused_key);
        errors++;
      end
      refused_key = first_refused_key();
    end
    send(key_req(IdxUpsert, refused_key));
    lookup_all();
  endtask

  // Failing bucket lines among random operations
  task automatic test_dram_error();
    log2_buckets = 4;
    glb_cfg.index_log2_buckets = 5'(log2_buckets);
    enable_index();
    u_mem.poison_read[loc_addr('{kind:LocBucket, bucket:30'd3, slot:6'd1})>>6] = 1'b1;
    for (int slot = 0; slot < 4; slot++) begin
      u_mem.poison_write[loc_addr('{kind:LocBucket, bucket:30'd5, slot:6'(slot)})>>6] = 1'b1;
    end
    make_keys(28, 1'b0);
    random_ops(3000, 1'b0);
    drain();
    lookup_all();
    if (result_seen[IdxError] < 20) begin
      $error("only %0d error answers", result_seen[IdxError]);
      errors++;
    end
  endtask

  // A failed overflow mirror write leaves the on-chip store as it was
  task automatic test_overflow_error();
    index_loc_t loc;
    idx_req_t   request;
    log2_buckets = 1;
    glb_cfg.index_log2_buckets = 5'(log2_buckets);
    enable_index();
    make_keys(21, 1'b1);
    for (int key = 0; key < 20; key++) send(key_req(IdxUpsert, key));
    drain();

    // Insert into the next free overflow slot fails
    for (int slot = overflow_slots - 1; slot >= 0; slot--) begin
      if (!model_overflow[slot].valid) loc = '{kind: LocOverflow, bucket: '0, slot: 6'(slot)};
    end
    u_mem.poison_write[loc_addr(loc)>>6] = 1'b1;
    send(key_req(IdxUpsert, 20));
    drain();
    send(key_req(IdxLookup, 20));
    drain();
    u_mem.poison_write.delete();

    // Replace and delete of an overflow entry fail
    loc = '0;
    for (int key = 0; key < 20 && loc.kind != LocOverflow; key++) begin
      loc = find_key(key_domain[key], key_digest[key]);
      if (loc.kind == LocOverflow) begin
        u_mem.poison_write[loc_addr(loc)>>6] = 1'b1;
        send(key_req(IdxUpsert, key));
        drain();
        request = key_req(IdxDelete, key);
        request.loc = loc;
        request.block = read_slot(loc).block;
        send(request);
        drain();
        send(key_req(IdxLookup, key));
        drain();
        u_mem.poison_write.delete();
        send(request);
        drain();
      end
    end
    if (result_seen[IdxError] != 3) begin
      $error("%0d error answers, expected 3", result_seen[IdxError]);
      errors++;
    end
    lookup_all();
  endtask

  // Lookups of one chunk every 195 cycles with the cache answering in 60
  task automatic test_throughput();
    log2_buckets = 12;
    glb_cfg.index_log2_buckets = 5'(log2_buckets);
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;
    u_mem.stall_percent = 0;
    rsp_ready_percent = 100;
    enable_index();
    make_keys(200, 1'b0);
    for (int key = 0; key < 100; key++) send(key_req(IdxUpsert, key));
    drain();
    worst_latency = 0;
    for (int key = 0; key < 200; key++) begin
      repeat (194) @(posedge clk);
      send(key_req(IdxLookup, key), 1'b1);
    end
    drain();
    if (worst_latency > 100) begin
      $error("lookup took %0d cycles", worst_latency);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("latency=%d", u_mem.latency_max)) u_mem.latency_min = u_mem.latency_max / 2;
    void'($value$plusargs("stall=%d", u_mem.stall_percent));
    void'($value$plusargs("rsp_ready=%d", rsp_ready_percent));

    glb_cfg = '0;
    glb_cfg.index_base = IndexBase;
    tbl_wr_valid = 1'b0;
    tbl_wr = '0;
    req_valid = 1'b0;
    req = '0;
    for (int slot = 0; slot < overflow_slots; slot++) model_overflow[slot] = '0;
    for (int slot = 0; slot < MaxBuckets * 4; slot++) model_bucket[slot] = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "random": test_random();
      "collide": test_collide();
      "reload": test_reload();
      "throughput": test_throughput();
      "full": test_full();
      "dram_error": test_dram_error();
      "overflow_error": test_overflow_error();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check_images();
    if (table_full_events != not_indexed) begin
      $error("%0d table-full events for %0d upserts not indexed", table_full_events, not_indexed);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d hits, %0d misses, %0d done, %0d not indexed, %0d overflow inserts, %0d errors",
             result_seen[IdxHit], result_seen[IdxMiss], result_seen[IdxDone], not_indexed,
             overflow_inserts, result_seen[IdxError]);
    $display("%0d responses, %0d in flight at most, worst latency %0d cycles", responses,
             max_outstanding, worst_latency);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
