// Unit testbench of the block maps against a count, L2P and ring model
module tb_map_ref;

  import cbg_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgLayout;
  localparam int Blocks = 24;
  localparam int Chunks = 16;
  localparam int Spaces = 2;
  localparam int WatchdogCycles = 2_000_000;
  localparam dram_addr_t BlkBase = 40'h1_0000;
  localparam dram_addr_t RingBase = 40'h2_0000;
  localparam dram_addr_t L2pBase0 = 40'h3_0000;
  localparam dram_addr_t L2pBase1 = 40'h4_0000;
  localparam count_max = 32'hFFFF_FFFF;

  logic clk;
  logic rst_n;
  glb_cfg_t glb_cfg;
  ns_cfg_t ns_cfg[Cfg.NumNs];
  logic ring_load_valid;
  block_t ring_load_head;
  block_t ring_load_tail;
  block_t ring_head;
  block_t ring_tail;
  logic req_valid;
  logic req_ready;
  map_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  map_rsp_t rsp;
  logic mc_req_valid;
  logic mc_req_ready;
  mc_req_t mc_req;
  logic mc_rsp_valid;
  logic mc_rsp_ready;
  mc_rsp_t mc_rsp;

  cbg_map_ref #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .glb_cfg(glb_cfg),
      .ns_cfg(ns_cfg),
      .ring_load_valid(ring_load_valid),
      .ring_load_head(ring_load_head),
      .ring_load_tail(ring_load_tail),
      .ring_head(ring_head),
      .ring_tail(ring_tail),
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
      .mc_rsp(mc_rsp)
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

  logic       [31:0] model_count              [Blocks];
  dom_t              model_domain             [Blocks];
  index_loc_t        model_loc                [Blocks];
  l2p_entry_t        model_l2p                [Spaces] [Chunks];
  block_t            model_ring               [     $];
  longint            model_head;
  longint            ring_size;

  // Set when a failed ring read is known to be waiting for an allocation
  bit                model_ring_failed = 1'b0;

  typedef struct {
    map_op_e     op;
    map_result_e result;
    l2p_entry_t  entry;
    block_t      block;
    index_loc_t  loc;
    dram_addr_t  sync_line;
    int          writebacks;
  } expect_t;

  expect_t expected               [256];
  bit      in_flight              [256];
  int      outstanding = 0;
  int      pushes_outstanding = 0;
  int      responses = 0;
  int      errors = 0;
  block_t  freed                  [  $];
  int      rsp_ready_percent = 80;
  string   test_name;
  int      seed;
  int      next_tag = 0;
  bit      check_line_lock = 1'b0;
  bit      trace = 1'b0;
  int      result_seen            [  8];
  bit      sync_ops = 1'b0;

  function automatic dram_addr_t ring_addr(input longint position);
    return RingBase + dram_addr_t'(position * 8);
  endfunction

  function automatic dram_addr_t l2p_addr(input map_req_t request);
    return (request.ns == 0 ? L2pBase0 : L2pBase1) + dram_addr_t'(request.chunk) * 8;
  endfunction

  function automatic dram_addr_t blk_addr(input int block);
    return BlkBase + dram_addr_t'(block * 16);
  endfunction

  // A read-modify-write fails when its read fails, or when it writes and the write fails
  function automatic bit access_fails(input dram_addr_t addr, input bit writes);
    return u_mem.line_fails(addr, 1'b0) || (writes && u_mem.line_fails(addr, 1'b1));
  endfunction

  // Apply an accepted request to the model and note its answer
  function automatic void model_apply(input map_req_t request);
    expect_t answer;
    int block = int'(request.block);
    answer.op = request.op;
    answer.result = MapOk;
    answer.entry = '0;
    answer.block = request.block;
    answer.loc = '0;
    answer.sync_line = '0;
    answer.writebacks = 0;
    case (request.op)
      MapL2pLookup: begin
        if (access_fails(l2p_addr(request), 1'b0)) answer.result = MapError;
        else answer.entry = model_l2p[request.ns][request.chunk];
      end
      MapL2pUpdate: begin
        if (access_fails(l2p_addr(request), 1'b1)) begin
          answer.result = MapError;
        end else begin
          answer.entry = model_l2p[request.ns][request.chunk];
          model_l2p[request.ns][request.chunk] = request.entry;
        end
      end
      MapPin: begin
        if (u_mem.line_fails(blk_addr(block), 1'b0)) answer.result = MapError;
        else if (model_count[block] == 0) answer.result = MapDying;
        else if (model_count[block] == count_max) answer.result = MapSaturated;
        else if (u_mem.line_fails(blk_addr(block), 1'b1)) answer.result = MapError;
        else model_count[block]++;
      end
      MapDecrement: begin
        if (access_fails(blk_addr(block), model_count[block] != 0)) begin
          answer.result = MapError;
        end else if (model_count[block] == 0) begin
          answer.result = MapError;
        end else begin
          model_count[block]--;
          if (model_count[block] == 0) begin
            answer.result = MapReachedZero;
            answer.loc = model_loc[block];
          end
        end
      end
      MapSetLoc: begin
        if (access_fails(blk_addr(block), 1'b1)) answer.result = MapError;
        else model_loc[block] = request.loc;
      end
      MapAlloc: begin
        if (model_ring.size() == 0) begin
          answer.result = MapRingEmpty;
        end else if (u_mem.line_fails(ring_addr(model_head), 1'b0)) begin
          answer.result = MapError;
        end else if (model_ring_failed) begin
          answer.result = MapError;
          model_ring_failed = 1'b0;
        end else begin
          // A block whose table write fails is taken from the ring and leaks
          answer.block = model_ring.pop_front();
          model_head   = (model_head + 1) % ring_size;
          if (access_fails(blk_addr(int'(answer.block)), 1'b1)) begin
            answer.result = MapError;
          end else begin
            model_count[answer.block] = 1;
            model_domain[answer.block] = request.domain;
            model_loc[answer.block] = '0;
          end
        end
      end
      MapL2pSync: begin
        answer.sync_line  = l2p_addr(request);
        answer.writebacks = u_mem.writebacks_of(answer.sync_line);
        if (u_mem.line_fails(answer.sync_line, 1'b1)) answer.result = MapError;
      end
      MapSyncAll: begin
        answer.writebacks = u_mem.writebacks_all;
        if (u_mem.writeback_all_fails) answer.result = MapError;
      end
      default: begin
        if (access_fails(ring_addr((model_head + model_ring.size()) % ring_size), 1'b1)) begin
          answer.result = MapError;
        end else begin
          model_ring.push_back(request.block);
        end
        pushes_outstanding++;
      end
    endcase
    expected[request.tag] = answer;
  endfunction

  // ---------------------------------------------------------------------------
  // Response check
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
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
      end else begin
        if ((answer.op == MapL2pLookup || answer.op == MapL2pUpdate) && answer.result == MapOk &&
            rsp.entry != answer.entry) begin
          $error("tag %0d op %s: entry %h, expected %h", rsp.tag, answer.op.name(), rsp.entry,
                 answer.entry);
          errors++;
        end
        if (answer.op == MapAlloc && answer.result == MapOk && rsp.block != answer.block) begin
          $error("tag %0d alloc: block %0d, expected %0d", rsp.tag, rsp.block, answer.block);
          errors++;
        end
        if (answer.result == MapReachedZero && rsp.loc != answer.loc) begin
          $error("tag %0d decrement: loc %h, expected %h", rsp.tag, rsp.loc, answer.loc);
          errors++;
        end
        if (answer.op == MapL2pSync && u_mem.writebacks_of(
                answer.sync_line
            ) <= answer.writebacks) begin
          $error("tag %0d sync answered without a write-back of line %h", rsp.tag,
                 answer.sync_line);
          errors++;
        end
        if (answer.op == MapSyncAll && u_mem.writebacks_all <= answer.writebacks) begin
          $error("tag %0d sync of all lines answered without a write-back", rsp.tag);
          errors++;
        end
      end
      result_seen[rsp.result]++;
      if (answer.op == MapPush) pushes_outstanding--;
      if (answer.result == MapReachedZero) freed.push_back(answer.block);
      in_flight[rsp.tag] = 1'b0;
      outstanding--;
      responses++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_ready <= 1'b0;
    else rsp_ready <= $urandom_range(99) < rsp_ready_percent;
  end

  // A block table line has at most one read-modify-write between its read and write
  bit line_open[dram_addr_t];

  always @(posedge clk) begin
    if (rst_n && check_line_lock && mc_req_valid && mc_req_ready && !mc_req.id[7] &&
        mc_req.addr >= BlkBase && mc_req.addr < RingBase) begin
      if (mc_req.op != McWrite) begin
        if (line_open.exists(mc_req.addr) && line_open[mc_req.addr]) begin
          $error("line %h read again before its write", mc_req.addr);
          errors++;
        end
        line_open[mc_req.addr] = 1'b1;
      end else begin
        line_open[mc_req.addr] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (trace && mc_req_valid && mc_req_ready) begin
      $display("%0t mc id %h write %0d addr %h data %h", $time, mc_req.id, mc_req.op == McWrite,
               mc_req.addr, mc_req.wdata[127:0]);
    end
    if (trace && mc_rsp_valid) begin
      $display("%0t mc rsp id %h write %0d data %h", $time, mc_rsp.id, mc_rsp.op == McWrite,
               mc_rsp.rdata[127:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  task automatic send(input map_req_t request, input bit back_to_back = 1'b0);
    int tag;
    while (outstanding >= 16 || in_flight[next_tag]) @(posedge clk);
    tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    request.tag = tag_t'(tag);
    if (!back_to_back) repeat ($urandom_range(2)) @(posedge clk);

    // Drive and sample away from the rising edge
    @(negedge clk);
    req = request;
    req_valid = 1'b1;
    #1;
    while (!req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    model_apply(request);
    if (trace) begin
      $display("%0t accept tag %0d %s ns %0d chunk %0d block %0d -> %s", $time, tag,
               request.op.name(), request.ns, request.chunk, request.block,
               expected[tag].result.name());
    end
    in_flight[tag] = 1'b1;
    outstanding++;
    req_valid <= 1'b0;
  endtask

  function automatic map_req_t make_req(input map_op_e op, input int block);
    map_req_t request;
    request = '0;
    request.op = op;
    request.block = block_t'(block);
    request.domain = dom_t'($urandom_range(15));
    request.ns = ns_t'($urandom_range(Spaces - 1));
    request.chunk = chunk_t'($urandom_range(Chunks - 1));
    request.entry.state = map_state_e'($urandom_range(2));
    request.entry.block = block_t'($urandom_range(Blocks - 1));
    request.loc.kind = loc_kind_e'($urandom_range(2));
    request.loc.bucket = 30'($urandom);
    request.loc.slot = 6'($urandom);
    return request;
  endfunction

  task automatic drain();
    int cycles = 0;
    while (outstanding != 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > 100_000) $fatal(1, "responses missing: %0d outstanding", outstanding);
    end
    repeat (20) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Images
  // ---------------------------------------------------------------------------

  function automatic logic [127:0] blk_entry(input int block);
    return 128'({
      model_loc[block].slot,
      model_loc[block].bucket,
      model_loc[block].kind,
      model_domain[block],
      model_count[block]
    });
  endfunction

  task automatic write_images();
    for (int block = 0; block < Blocks; block += 4) begin
      line_t line;
      for (int entry = 0; entry < 4; entry++) line[128*entry+:128] = blk_entry(block + entry);
      u_mem.write_line(BlkBase + dram_addr_t'(block * 16), line);
    end
    for (int space = 0; space < Spaces; space++) begin
      for (int chunk = 0; chunk < Chunks; chunk += 8) begin
        line_t line = '0;
        for (int entry = 0; entry < 8; entry++) begin
          line[64*entry+:64] = 64'(model_l2p[space][chunk+entry]);
        end
        u_mem.write_line((space == 0 ? L2pBase0 : L2pBase1) + dram_addr_t'(chunk * 8), line);
      end
    end
    for (int position = 0; position < model_ring.size(); position++) begin
      longint place = (model_head + position) % ring_size;
      line_t  line = u_mem.read_line(ring_addr(place));
      line[64*(place%8)+:64] = 64'(model_ring[position]);
      u_mem.write_line(ring_addr(place), line);
    end
  endtask

  task automatic check_images();
    for (int block = 0; block < Blocks; block++) begin
      line_t line = u_mem.read_line(BlkBase + dram_addr_t'(block * 16));
      logic [127:0] entry = line[128*(block%4)+:128];
      if (entry[73:0] != blk_entry(block)) begin
        $error("block %0d: table entry %h, expected %h", block, entry[73:0], blk_entry(block));
        errors++;
      end
    end
    for (int space = 0; space < Spaces; space++) begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        line_t line = u_mem.read_line((space == 0 ? L2pBase0 : L2pBase1) + dram_addr_t'(chunk * 8));
        if (line[64*(chunk%8)+:42] != 42'(model_l2p[space][chunk])) begin
          $error("ns %0d chunk %0d: L2P %h, expected %h", space, chunk, line[64*(chunk%8)+:42],
                 model_l2p[space][chunk]);
          errors++;
        end
      end
    end
    if (longint'(ring_head) != model_head ||
        longint'(ring_tail) != (model_head + model_ring.size()) % ring_size) begin
      $error("ring head %0d tail %0d, expected %0d and %0d", ring_head, ring_tail, model_head,
             (model_head + model_ring.size()) % ring_size);
      errors++;
    end
    for (int position = 0; position < model_ring.size(); position++) begin
      longint place = (model_head + position) % ring_size;
      line_t  line = u_mem.read_line(ring_addr(place));
      if (line[64*(place%8)+:40] != model_ring[position]) begin
        $error("ring entry %0d: block %0d, expected %0d", place, line[64*(place%8)+:40],
               model_ring[position]);
        errors++;
      end
    end
  endtask

  // Blocks below first_free are in use, the rest start on the ring
  task automatic setup(input int first_free, input longint entries, input longint head);
    ring_size  = entries;
    model_head = head;
    model_ring.delete();
    for (int block = 0; block < Blocks; block++) begin
      model_count[block] = (block < first_free) ? 32'($urandom_range(3, 1)) : 0;
      model_domain[block] = dom_t'($urandom_range(15));
      model_loc[block] = '{kind: LocBucket, bucket: 30'($urandom), slot: 6'($urandom_range(3))};
      if (block >= first_free) model_ring.push_back(block_t'(block));
    end
    for (int space = 0; space < Spaces; space++) begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        model_l2p[space][chunk] = '{
            state: map_state_e'($urandom_range(2)),
            block: block_t'($urandom_range(Blocks - 1))
        };
      end
    end
    glb_cfg.ring_entries = block_t'(entries);
    glb_cfg.blk_count = block_t'(Blocks);
    write_images();
    @(posedge clk);
    ring_load_head  <= block_t'(head);
    ring_load_tail  <= block_t'((head + model_ring.size()) % entries);
    ring_load_valid <= 1'b1;
    @(posedge clk);
    ring_load_valid <= 1'b0;
    repeat (5) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic random_ops(input int count);
    for (int index = 0; index < count; index++) begin
      int pick = $urandom_range(99);
      map_req_t request;
      if (sync_ops && pick % 10 == 0) begin
        request = make_req(($urandom_range(3) == 0) ? MapSyncAll : MapL2pSync, 0);
      end else if (pick < 25) begin
        request = make_req(MapPin, $urandom_range(Blocks - 1));
      end else if (pick < 45) begin
        request = make_req(MapDecrement, $urandom_range(Blocks - 1));
      end else if (pick < 53) begin
        request = make_req(MapSetLoc, $urandom_range(Blocks - 1));
      end else if (pick < 68) begin
        request = make_req(MapL2pUpdate, 0);
      end else if (pick < 78) begin
        request = make_req(MapL2pLookup, 0);
      end else if (pick < 89 && freed.size() != 0) begin
        request = make_req(MapPush, int'(freed.pop_front()));
      end else begin
        // Allocations wait for pushes in flight so that the model knows the ring
        while (pushes_outstanding != 0) @(posedge clk);
        request = make_req(MapAlloc, 0);
      end
      send(request);
    end
  endtask

  task automatic test_random();
    setup(12, Blocks + 1, longint'($urandom_range(Blocks)));
    random_ops(3000);
    drain();
  endtask

  task automatic test_line_lock();
    check_line_lock = 1'b1;
    setup(Blocks, Blocks + 1, 0);
    for (int round = 0; round < 200; round++) begin
      int base = 4 * $urandom_range(Blocks / 4 - 1);
      send(make_req(MapPin, base), 1'b1);
      send(make_req(MapPin, base + 1), 1'b1);
      send(make_req(MapPin, base + 2), 1'b1);
      send(make_req(MapPin, base + 2), 1'b1);
      if (round % 16 == 15) drain();
    end
    drain();
  endtask

  task automatic test_saturate();
    map_req_t overwrite;
    setup(Blocks, Blocks + 1, 0);
    model_count[0]  = count_max - 1;
    model_count[1]  = count_max;
    model_count[2]  = 0;
    model_l2p[0][5] = '{state: MapBlock, block: block_t'(0)};
    write_images();
    send(make_req(MapPin, 0));
    send(make_req(MapPin, 0));
    send(make_req(MapPin, 1));
    send(make_req(MapDecrement, 1));
    send(make_req(MapPin, 1));
    send(make_req(MapPin, 1));
    send(make_req(MapPin, 2));
    send(make_req(MapDecrement, 2));

    // Overwrite of a chunk that maps the saturated block, then its decrement
    overwrite = make_req(MapL2pUpdate, 0);
    overwrite.ns = '0;
    overwrite.chunk = chunk_t'(5);
    overwrite.entry = '{state: MapBlock, block: block_t'(3)};
    send(overwrite);
    send(make_req(MapDecrement, 0));
    send(make_req(MapPin, 0));
    send(make_req(MapPin, 0));
    send(make_req(MapDecrement, 0));
    drain();

    // Counts the sequence must leave, worked out by hand
    if (model_count[0] != count_max - 1 || model_count[1] != count_max || model_count[2] != 0) begin
      $error("saturation sequence left counts %h, %h and %h", model_count[0], model_count[1],
             model_count[2]);
      errors++;
    end
    if (result_seen[MapSaturated] != 4 || result_seen[MapDying] != 1) begin
      $error("%0d saturated and %0d dying answers, expected 4 and 1", result_seen[MapSaturated],
             result_seen[MapDying]);
      errors++;
    end
  endtask

  // Failing block table and L2P lines among random operations
  task automatic test_dram_error();
    setup(12, Blocks + 1, longint'($urandom_range(Blocks)));
    u_mem.poison_read[blk_addr(0)>>6] = 1'b1;
    u_mem.poison_write[blk_addr(8)>>6] = 1'b1;
    u_mem.poison_read[L2pBase0>>6] = 1'b1;
    u_mem.poison_write[(L2pBase1+64)>>6] = 1'b1;
    sync_ops = 1'b1;
    random_ops(3000);
    drain();
    u_mem.writeback_all_fails = 1'b1;
    random_ops(300);
    drain();
    if (result_seen[MapError] < 50) begin
      $error("only %0d error answers", result_seen[MapError]);
      errors++;
    end
  endtask

  // A failed prefetch read, the retry after it, and a failed push
  task automatic test_ring_error();
    int allocated;
    u_mem.poison_read[ring_addr(8)>>6] = 1'b1;
    setup(12, Blocks + 1, 8);
    repeat (3) send(make_req(MapAlloc, 0));
    drain();
    repeat (200) @(posedge clk);
    u_mem.poison_read.delete();
    model_ring_failed = 1'b1;
    for (int index = 0; index < 6; index++) send(make_req(MapAlloc, 0));
    drain();
    if (result_seen[MapError] != 4 || result_seen[MapOk] != 5) begin
      $error("%0d error and %0d ok answers to allocations, expected 4 and 5",
             result_seen[MapError], result_seen[MapOk]);
      errors++;
    end

    // Free the allocated blocks and push them, the first push to a failing line
    allocated = 0;
    for (int block = 0; block < Blocks; block++) begin
      if (model_count[block] == 1 && block >= 12) begin
        send(make_req(MapDecrement, block));
        allocated++;
      end
    end
    drain();
    u_mem.poison_write[ring_addr((model_head+model_ring.size())%ring_size)>>6] = 1'b1;
    send(make_req(MapPush, int'(freed[0])));
    drain();
    u_mem.poison_write.delete();
    while (freed.size() != 0) send(make_req(MapPush, int'(freed.pop_front())), 1'b1);
    drain();
    if (result_seen[MapError] != 5 || allocated != 5) begin
      $error("push to a failing line: %0d errors, %0d blocks freed", result_seen[MapError],
             allocated);
      errors++;
    end
  endtask

  // Sync requests among updates of the same lines, none of which may wait on a lock
  task automatic test_sync();
    setup(Blocks, Blocks + 1, 0);
    for (int round = 0; round < 300; round++) begin
      map_req_t update = make_req(MapL2pUpdate, 0);
      map_req_t sync = make_req(MapL2pSync, 0);
      sync.ns = update.ns;
      sync.chunk = update.chunk;
      // Failures start with no access in flight, so the model knows which fail
      if (round == 150) begin
        drain();
        u_mem.poison_write[L2pBase1>>6] = 1'b1;
      end
      if (round == 200) begin
        drain();
        u_mem.writeback_all_fails = 1'b1;
      end
      send(update, 1'b1);
      send(sync, 1'b1);
      send(make_req(MapL2pUpdate, 0), 1'b1);
      if (round % 8 == 0) send(make_req(MapSyncAll, 0), 1'b1);
      if (round % 32 == 31) drain();
    end
    drain();
    if (result_seen[MapError] == 0) begin
      $error("no sync met a failed write-back");
      errors++;
    end
  endtask

  // A ring of 13 entries starting near its end, so head, tail and prefetch wrap
  task automatic test_ring();
    setup(12, 13, 9);
    repeat (30) begin
      int allocs = $urandom_range(Blocks / 2 + 2);
      for (int index = 0; index < allocs; index++) send(make_req(MapAlloc, 0));
      // Free some of the allocated blocks again
      for (int index = 0; index < int'($urandom_range(12)); index++) begin
        int start = $urandom_range(Blocks - 1);
        for (int step = 0; step < Blocks; step++) begin
          int block = (start + step) % Blocks;
          if (model_count[block] != 0) begin
            send(make_req(MapDecrement, block));
            break;
          end
        end
      end
      drain();
      while (freed.size() != 0) send(make_req(MapPush, int'(freed.pop_front())), 1'b1);
      while (pushes_outstanding != 0) @(posedge clk);
    end
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("latency=%d", u_mem.latency_max)) u_mem.latency_min = u_mem.latency_max / 2;
    void'($value$plusargs("stall=%d", u_mem.stall_percent));
    trace = $test$plusargs("trace");
    void'($value$plusargs("rsp_ready=%d", rsp_ready_percent));

    glb_cfg = '0;
    glb_cfg.enable = 1'b1;
    glb_cfg.blk_table_base = BlkBase;
    glb_cfg.ring_base = RingBase;
    for (int space = 0; space < Cfg.NumNs; space++) ns_cfg[space] = '0;
    ns_cfg[0].l2p_base = L2pBase0;
    ns_cfg[1].l2p_base = L2pBase1;
    req_valid = 1'b0;
    req = '0;
    ring_load_valid = 1'b0;
    ring_load_head = '0;
    ring_load_tail = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "random": test_random();
      "line_lock": test_line_lock();
      "saturate": test_saturate();
      "ring": test_ring();
      "dram_error": test_dram_error();
      "ring_error": test_ring_error();
      "sync": test_sync();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check_images();
    if (test_name == "ring" && result_seen[MapRingEmpty] == 0) begin
      $error("the ring never ran empty");
      errors++;
    end
    if (test_name == "random" && (result_seen[MapReachedZero] == 0 || result_seen[MapDying] == 0)) begin
      $error("no decrement reached zero or no pin met a dying block");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d ok, %0d dying, %0d saturated, %0d ring empty, %0d reached zero, %0d errors",
             result_seen[MapOk], result_seen[MapDying], result_seen[MapSaturated],
             result_seen[MapRingEmpty], result_seen[MapReachedZero], result_seen[MapError]);
    $display("%0d responses, %0d line reads, %0d line writes", responses, u_mem.reads,
             u_mem.writes);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
