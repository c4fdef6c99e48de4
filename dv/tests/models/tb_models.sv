// Self-test of the top-level models, reference store and image checker
module tb_models;
  import cbg_pkg::*;
  import cbg_top_tb_pkg::*;

  logic clk = 0;
  always #2 clk = ~clk;
  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  cbg_axil_if bar_if (.clk(clk));
  cbg_haxi_if host_if (.clk(clk));
  cbg_daxi_if #(.IdW(6)) dram_if (.clk(clk));
  cbg_flash_if flash_if (.clk(clk));

  cbg_rng rng;
  cbg_host_mem mem;
  cbg_host_axi host_axi;
  cbg_dram_model dram;
  cbg_flash_model flash;
  int unsigned errors;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("selftest: %s", message);
    end
  endfunction

  // Host AXI master side
  task automatic host_write(longint unsigned addr, int unsigned len, line_t data[$],
                            logic [63:0] strobe[$], int unsigned id);
    @(negedge clk);
    host_if.awvalid = 1;
    host_if.awid = id;
    host_if.awaddr = addr;
    host_if.awlen = len;
    host_if.awsize = 6;
    host_if.awburst = 1;
    forever begin
      #1;
      if (host_if.awready) break;
      @(negedge clk);
    end
    @(negedge clk);
    host_if.awvalid = 0;
    for (int beat = 0; beat <= len; beat++) begin
      host_if.wvalid = 1;
      host_if.wdata  = data[beat];
      host_if.wstrb  = strobe[beat];
      host_if.wlast  = beat == len;
      forever begin
        #1;
        if (host_if.wready) break;
        @(negedge clk);
      end
      @(negedge clk);
    end
    host_if.wvalid = 0;
    host_if.bready = 1;
    forever begin
      #1;
      if (host_if.bvalid) begin
        check(host_if.bid == id, "host B id");
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    host_if.bready = 0;
  endtask

  // Several reads in flight with distinct IDs, beats collected as they come
  task automatic host_reads(longint unsigned addr[$], int unsigned len[$],
                            output line_t result[int unsigned][$], output int unsigned switches);
    int unsigned pending = 0;
    int unsigned last_id = 'hff;
    switches = 0;
    foreach (addr[i]) begin
      @(negedge clk);
      host_if.arvalid = 1;
      host_if.arid = i;
      host_if.araddr = addr[i];
      host_if.arlen = len[i];
      host_if.arsize = 6;
      host_if.arburst = 1;
      forever begin
        #1;
        if (host_if.arready) break;
        @(negedge clk);
      end
    end
    @(negedge clk);
    host_if.arvalid = 0;
    host_if.rready  = 1;
    foreach (len[i]) pending += len[i] + 1;
    while (pending > 0) begin
      #1;
      if (host_if.rvalid) begin
        result[host_if.rid].push_back(host_if.rdata);
        check(host_if.rlast == (result[host_if.rid].size() == len[host_if.rid] + 1), "host RLAST");
        if (last_id != 'hff && last_id != host_if.rid) switches++;
        last_id = host_if.rid;
        pending--;
      end
      @(negedge clk);
    end
    host_if.rready = 0;
  endtask

  task automatic test_host();
    byte unsigned shadow[longint unsigned];
    longint unsigned page = 64'h0000_0042_0000_0000;
    int unsigned total_switches = 0;
    for (int round = 0; round < 20; round++) begin
      longint unsigned addrs[$];
      int unsigned lens[$];
      line_t result[int unsigned][$];
      int unsigned switches;
      for (int w = 0; w < 4; w++) begin
        longint unsigned addr = page + 4 * rng.range(0, 900);
        int unsigned room = (4096 - int'(addr % 4096) + int'(addr % 64)) / 64;
        int unsigned len = rng.range(0, room > 8 ? 7 : room - 1);
        line_t data[$];
        logic [63:0] strobe[$];
        for (int beat = 0; beat <= len; beat++) begin
          line_t value = {8{rng.next()}};
          logic [63:0] mask = rng.next();
          if (beat == 0) mask &= ~64'(0) << (addr % 64);
          data.push_back(value);
          strobe.push_back(mask);
          for (int b = 0; b < 64; b++) begin
            if (mask[b]) shadow[(addr&~64'd63)+64*beat+b] = value[b*8+:8];
          end
        end
        host_write(addr, len, data, strobe, rng.range(0, 255));
      end
      for (int r = 0; r < 4; r++) begin
        addrs.push_back(page + 64 * rng.range(0, 56));
        lens.push_back(rng.range(0, 7));
      end
      host_reads(addrs, lens, result, switches);
      total_switches += switches;
      foreach (addrs[i]) begin
        foreach (result[i][beat]) begin
          for (int b = 0; b < 64; b++) begin
            longint unsigned byte_addr = (addrs[i] & ~64'd63) + 64 * beat + b;
            byte unsigned expected = shadow.exists(byte_addr) ? shadow[byte_addr] : 0;
            check(result[i][beat][b*8+:8] == expected, $sformatf(
                  "host read %h byte %0d", addrs[i], b));
          end
        end
      end
    end
    check(total_switches > 0, "host read data never interleaved across IDs");
    $display("selftest: host AXI %0d reads, %0d writes, %0d ID switches", host_axi.reads_done,
             host_axi.writes_done, total_switches);
  endtask

  // Two write bursts on the host port from a master that holds the data of
  // the second until its address is taken. The handshakes are read from the
  // model's own counts, one cycle after its sample point, so the master's
  // drive never races the model's ready rules.
  task automatic held_data_bursts(input string mode, output bit stalled,
                                  output bit address_before_first_data,
                                  output bit address_with_own_beat);
    cbg_axi_write_order order = host_axi.write_order;
    longint unsigned page = 64'h0000_0043_0000_0000;
    int unsigned first_length = 8;
    int unsigned second_length = 4;
    longint unsigned first_done_cycle = 0;
    longint unsigned address_cycle = 0;
    longint unsigned own_beat_cycle = 0;
    bit address_taken = 0;
    order.set_mode(mode);
    order.clear();
    host_if.bready = 1;
    @(posedge clk);
    #1;
    fork
      // Address channel: both addresses back to back
      begin
        longint unsigned addresses_seen;
        for (int burst = 0; burst < 2; burst++) begin
          addresses_seen = order.aw_taken;
          host_if.awvalid = 1;
          host_if.awid = 10 + burst;
          host_if.awaddr = page + 4096 * burst;
          host_if.awlen = burst == 0 ? first_length - 1 : second_length - 1;
          host_if.awsize = 6;
          host_if.awburst = 1;
          do begin
            @(posedge clk);
            #1;
          end while (order.aw_taken == addresses_seen);
          if (burst == 1) begin
            address_taken = 1;
            address_cycle = tb_cycle;
          end
        end
        host_if.awvalid = 0;
      end

      // Data channel: the first burst at once, the second once its address
      // was taken or the model has called the channels stuck
      begin
        int unsigned beats_seen;
        for (int beat = 0; beat < first_length + second_length; beat++) begin
          beats_seen = order.w_beats + 64 * int'(order.w_bursts);
          if (beat == first_length) begin
            host_if.wvalid = 0;
            while (!address_taken && !order.stalled) begin
              @(posedge clk);
              #1;
            end
          end
          host_if.wvalid = 1;
          host_if.wdata  = {8{rng.next()}};
          host_if.wstrb  = '1;
          host_if.wlast  = beat == first_length - 1 || beat == first_length + second_length - 1;
          do begin
            @(posedge clk);
            #1;
          end while (order.w_beats + 64 * int'(order.w_bursts) == beats_seen);
          if (beat == first_length - 1) first_done_cycle = tb_cycle;
          if (beat == first_length) own_beat_cycle = tb_cycle;
        end
        host_if.wvalid = 0;
      end
    join
    repeat (300) @(negedge clk);
    host_if.bready = 0;
    check(host_axi.outstanding() == 0, $sformatf("%s: held-data writes not answered", mode));
    stalled = order.stalled;
    address_before_first_data = address_cycle < first_done_cycle;
    address_with_own_beat = address_cycle == own_beat_cycle && order.aw_with_first_beat == 2;
  endtask

  // The strict mode takes an address only with its own first beat, so the
  // master above stalls there and moves on only once it gives up holding
  task automatic test_write_order();
    bit stalled;
    bit early;
    bit together;
    host_axi.aw_ready_percent = 100;
    host_axi.w_ready_percent = 100;
    host_axi.write_order.w_wait_limit = 200;
    host_axi.write_order.report_stalls = 0;

    held_data_bursts("aw_with_w", stalled, early, together);
    check(!stalled, "aw_with_w stalled on a master that holds data for its address");
    check(early, "aw_with_w did not take the address with a beat of the burst before");

    held_data_bursts("aw_with_own_w", stalled, early, together);
    check(stalled, "aw_with_own_w took an address before its own data");
    check(!early, "aw_with_own_w took an address with a beat of the burst before");
    check(together, "aw_with_own_w did not take each address with its own first beat");

    host_axi.write_order.set_mode("coin");
    host_axi.write_order.clear();
    host_axi.write_order.w_wait_limit = 1000;
    host_axi.write_order.report_stalls = 1;
    host_axi.aw_ready_percent = 80;
    host_axi.w_ready_percent = 80;
    $display(
        "selftest: host write order, aw_with_own_w stalls a master that holds data for its address");
  endtask

  // DRAM: line writes then reads with many IDs outstanding
  task automatic test_dram();
    logic [511:0] shadow[longint unsigned];
    int unsigned order[$];
    int unsigned out_of_order = 0;
    for (int i = 0; i < 32; i++) begin
      longint unsigned addr = 64 * rng.range(0, 4095);
      logic [511:0] value = {8{rng.next()}};
      shadow[addr] = value;
      @(negedge clk);
      dram_if.awvalid = 1;
      dram_if.awid = i;
      dram_if.awaddr = addr;
      dram_if.awlen = 1;
      dram_if.awsize = 5;
      dram_if.awburst = 1;
      dram_if.wvalid = 1;
      dram_if.wdata = value[255:0];
      dram_if.wstrb = '1;
      dram_if.wlast = 0;
      forever begin
        #1;
        if (dram_if.awready && dram_if.wready) break;
        @(negedge clk);
      end
      @(negedge clk);
      dram_if.awvalid = 0;
      dram_if.wdata   = value[511:256];
      dram_if.wlast   = 1;
      forever begin
        #1;
        if (dram_if.wready) break;
        @(negedge clk);
      end
      @(negedge clk);
      dram_if.wvalid = 0;
    end
    dram_if.bready = 1;
    repeat (200) @(negedge clk);
    dram_if.bready = 0;
    check(dram.outstanding() == 0, "dram writes not all answered");
    foreach (shadow[addr])
      check(dram.peek_line(addr) == shadow[addr], $sformatf("dram backdoor %h", addr));

    // Reads with IDs 0..31 back to back
    fork
      begin
        int unsigned id = 0;
        foreach (shadow[addr]) begin
          @(negedge clk);
          dram_if.arvalid = 1;
          dram_if.arid = id++;
          dram_if.araddr = addr;
          dram_if.arlen = 1;
          dram_if.arsize = 5;
          dram_if.arburst = 1;
          forever begin
            #1;
            if (dram_if.arready) break;
            @(negedge clk);
          end
        end
        @(negedge clk);
        dram_if.arvalid = 0;
      end
      begin
        logic [255:0] low[int unsigned];
        longint unsigned addrs[$];
        foreach (shadow[addr]) addrs.push_back(addr);
        dram_if.rready = 1;
        while (order.size() < addrs.size()) begin
          #1;
          if (dram_if.rvalid) begin
            if (!dram_if.rlast) low[dram_if.rid] = dram_if.rdata;
            else begin
              check({dram_if.rdata, low[dram_if.rid]} == shadow[addrs[dram_if.rid]], $sformatf(
                    "dram read id %0d", dram_if.rid));
              if (order.size() > 0 && dram_if.rid < order[order.size()-1]) out_of_order++;
              order.push_back(dram_if.rid);
            end
          end
          @(negedge clk);
        end
        dram_if.rready = 0;
      end
    join
    check(out_of_order > 0, "dram never answered out of order");
    $display("selftest: dram %0d line reads, %0d out of order", order.size(), out_of_order);
  endtask

  // Flash: write, read back, flush, media errors
  task automatic flash_command(int unsigned tag, int unsigned op, longint unsigned block);
    @(negedge clk);
    flash_if.cmd_valid = 1;
    flash_if.cmd_tag = tag;
    flash_if.cmd_op = op;
    flash_if.cmd_fua = 0;
    flash_if.cmd_domain = 0;
    flash_if.cmd_block = block;
    forever begin
      #1;
      if (flash_if.cmd_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    flash_if.cmd_valid = 0;
  endtask

  task automatic flash_data(int unsigned tag, content_t content);
    for (int line = 0; line < 64; line++) begin
      flash_if.wr_tvalid = 1;
      flash_if.wr_tdata = content_line(content, line);
      flash_if.wr_tid = tag;
      flash_if.wr_tlast = line == 63;
      forever begin
        #1;
        if (flash_if.wr_tready) break;
        @(negedge clk);
      end
      @(negedge clk);
    end
    flash_if.wr_tvalid = 0;
  endtask

  task automatic flash_wait(int unsigned tag, output int unsigned status, output line_t data[$]);
    flash_if.cpl_ready = 1;
    flash_if.rd_tready = 1;
    forever begin
      #1;
      if (flash_if.rd_tvalid) begin
        check(flash_if.rd_tid == tag, "flash read tid");
        data.push_back(flash_if.rd_tdata);
      end
      if (flash_if.cpl_valid) begin
        check(flash_if.cpl_tag == tag, "flash completion tag");
        status = flash_if.cpl_status;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    flash_if.cpl_ready = 0;
    flash_if.rd_tready = 0;
  endtask

  task automatic test_flash();
    int unsigned status;
    line_t data[$];
    content_t content = content_of(77);
    int unsigned failures = 0;
    flash_command(3, FlashWrite, 500);
    flash_data(3, content);
    flash_wait(3, status, data);
    check(status == 0, "flash write status");
    data.delete();
    flash_command(4, FlashRead, 500);
    flash_wait(4, status, data);
    check(status == 0 && data.size() == 64, "flash read status and length");
    foreach (data[i])
      check(data[i] == content_line(content, i), $sformatf("flash read line %0d", i));
    data.delete();
    flash_command(5, FlashFlush, 0);
    flash_wait(5, status, data);
    check(status == 0 && data.size() == 0, "flash flush");

    // Three failed attempts in a row, then success
    flash.media_error_percent = 100;
    flash.attempts_weight = '{0, 0, 100};
    for (int attempt = 0; attempt < 3; attempt++) begin
      data.delete();
      flash_command(6, FlashRead, 500);
      flash_wait(6, status, data);
      check(data.size() == 64, "failed read still sends its beats");
      if (status == 1) failures++;
      flash.media_error_percent = 0;
    end
    data.delete();
    flash_command(6, FlashRead, 500);
    flash_wait(6, status, data);
    check(failures == 3 && status == 0, $sformatf(
          "%0d failed attempts then status %0d", failures, status));
    check(flash.faults.size() == 3 && flash.faults[2].final_error && !flash.faults[1].final_error,
          "fault records");
    check(flash.faults[2].first_line == content_line(content, 0), "fault names the block's data");
    $display("selftest: flash %0d commands, %0d faults", flash.commands, flash.faults.size());
  endtask

  // Reference store windows
  task automatic test_store();
    cbg_ref_store store = new();
    cbg_ref_write first;
    cbg_ref_write second;
    content_t options[$];
    content_t a = content_of(1);
    content_t b = content_of(2);
    content_t c = content_of(3);
    tb_cycle = 1000;
    first = store.write_submitted(0, 5, a, 1);
    tb_cycle = 1100;
    store.write_completed(first, 0);
    store.candidates(0, 5, 1200, 1300, options);
    check(options.size() == 1 && options[0] == a, "completed write is the only candidate");
    store.candidates(0, 5, 900, 1300, options);
    check(options.size() == 2, "read overlapping a write sees old and new");
    tb_cycle = 1400;
    second   = store.write_submitted(0, 5, b, 2);
    store.candidates(0, 5, 1450, 1500, options);
    check(options.size() == 2, "write in flight adds a candidate");
    tb_cycle = 1600;
    store.write_completed(second, 1);
    store.candidates(0, 5, 1700, 1800, options);
    check(options.size() == 2, "failed write leaves the old content possible");
    tb_cycle = 1700;
    second   = store.write_submitted(0, 5, c, 3);
    tb_cycle = 1900;
    store.write_completed(second, 0);
    store.candidates(0, 5, 2000, 2100, options);
    check(options.size() == 1 && options[0] == c, "a later sure write hides older ones");
    store.candidates(0, 6, 2000, 2100, options);
    check(options.size() == 1 && options[0] == 0, "unwritten chunk reads zero");
  endtask

  // Image checker on a hand-built image, then with faults planted
  task automatic test_image();
    cbg_tb_config cfg = new();
    cbg_ref_store store = new();
    cbg_image_checker image = new(cfg, dram, flash, store);
    content_t contents[3];
    longint unsigned blocks[3] = '{10, 11, 12};
    int unsigned baseline;
    bit [255:0] midstate;
    cfg.blk_count = 64;
    cfg.ring_entries = 65;
    cfg.index_log2_buckets = 4;
    cfg.ns[0].enabled = 1;
    cfg.ns[0].size_lbas = 16;
    cfg.ns[1].enabled = 1;
    cfg.ns[1].size_lbas = 16;
    for (int d = 0; d < 16; d++) cfg.dom[d].salt = {8{rng.next()}};
    dram.words.delete();

    // Chunks 0..2 of ns 0 and chunk 4 of ns 1 (same domain) share content 0
    foreach (contents[i]) contents[i] = content_of(500 + i);
    foreach (blocks[i]) begin
      logic [255:0] digest = image.digest_of_content(0, contents[i]);
      longint unsigned bucket = digest[3:0];
      line_t entry = '0;
      for (int line = 0; line < 64; line++)
      flash.write_block_line(blocks[i], line, content_line(contents[i], line));
      entry[255:0] = digest;
      entry[295:256] = blocks[i];
      entry[300] = 1;
      dram.poke_line(cfg.index_base + bucket * 256 + 64 * i, entry);
      dram.poke_qword(cfg.blk_table_base + 16 * blocks[i], {
                      26'd0, 2'd1, 4'd0, i == 0 ? 32'd2 : 32'd1});
      dram.poke_qword(cfg.ns[0].l2p_base + 8 * i, {22'd0, 2'd2, 40'(blocks[i])});
      store.settle(0, i, contents[i]);
    end
    dram.poke_qword(cfg.ns[1].l2p_base + 8 * 4, {22'd0, 2'd2, 40'(blocks[0])});
    store.settle(1, 4, contents[0]);

    // Block table location: bucket [67:38] and slot [73:68] straddle the qwords
    foreach (blocks[i]) begin
      logic [255:0] digest = image.digest_of_content(0, contents[i]);
      logic [127:0] entry = {
        dram.peek_qword(cfg.blk_table_base + 16 * blocks[i] + 8),
        dram.peek_qword(cfg.blk_table_base + 16 * blocks[i])
      };
      entry[67:38] = digest[3:0];
      entry[73:68] = i;
      dram.poke_qword(cfg.blk_table_base + 16 * blocks[i], entry[63:0]);
      dram.poke_qword(cfg.blk_table_base + 16 * blocks[i] + 8, entry[127:64]);
    end

    // Free ring holds every other block
    cfg.ring_head = 3;
    cfg.ring_tail = 3;
    for (longint unsigned block = 0; block < 64; block++) begin
      if (block == 10 || block == 11 || block == 12) continue;
      dram.poke_qword(cfg.ring_base + 8 * cfg.ring_tail, block);
      cfg.ring_tail = (cfg.ring_tail + 1) % cfg.ring_entries;
    end

    image.check();
    check(image.errors == 0, "clean image reported errors");

    // Count off by one
    image.expect_faults = 1;
    baseline = image.errors;
    dram.poke_qword(cfg.blk_table_base + 16 * 11, dram.peek_qword(cfg.blk_table_base + 16 * 11
                    ) + 1);
    image.check();
    check(image.errors > baseline, "count fault not found");
    dram.poke_qword(cfg.blk_table_base + 16 * 11, dram.peek_qword(cfg.blk_table_base + 16 * 11
                    ) - 1);

    // A used block also in the ring
    baseline = image.errors;
    dram.poke_qword(cfg.ring_base + 8 * cfg.ring_head, 12);
    image.check();
    check(image.errors > baseline, "ring fault not found");
    dram.poke_qword(cfg.ring_base + 8 * cfg.ring_head, 0);

    // One digest entered twice
    baseline = image.errors;
    begin
      logic [255:0] digest = image.digest_of_content(0, contents[1]);
      dram.poke_line(cfg.overflow_base(), dram.peek_line(cfg.index_base + 256 * digest[3:0] + 64));
    end
    image.check();
    check(image.errors > baseline, "duplicate digest not found");
    dram.poke_line(cfg.overflow_base(), '0);

    // A chunk holding data nobody wrote
    baseline = image.errors;
    flash.write_block_line(12, 5, '1);
    image.check();
    check(image.errors > baseline, "wrong chunk data not found");
    $display("selftest: image checker found every planted fault (%0d reports)", image.errors);
  endtask

  // PRP layouts walked by the NVMe rules, independently of the builder
  task automatic test_prps();
    cbg_axil_master bar = new("bar", bar_if);
    cbg_host_nvme host = new(mem, bar, rng.fork_child());
    int unsigned chained = 0;
    for (int n = 0; n < 60; n++) begin
      cbg_host_cmd cmd = new();
      longint unsigned entries[$];
      longint unsigned list;
      int unsigned page_count;
      cmd.opcode = OpcWrite;
      cmd.slba = 0;
      cmd.nlb = rng.range(0, 8);
      cmd.bytes = 4096 * (cmd.nlb + 1);
      for (int c = 0; c <= cmd.nlb; c++) cmd.content.push_back(content_of(3000 + 16 * n + c));
      host.build_prps(cmd);
      host.write_data(cmd);

      // Page list from PRP1 and PRP2
      check(cmd.prp1 % 4 == 0, "PRP1 dword aligned");
      page_count = int'((cmd.prp1 % 4096 + cmd.bytes + 4095) / 4096);
      entries.push_back(cmd.prp1);
      if (page_count == 2) entries.push_back(cmd.prp2);
      if (page_count > 2) begin
        list = cmd.prp2;
        check(list % 8 == 0, "list pointer qword aligned");
        while (entries.size() < page_count) begin
          longint unsigned value = mem.read_qword(list);
          begin
            if ((list % 4096) == 4088 && entries.size() < page_count - 1) begin
              list = value;
              chained++;
              check(list % 4096 == 0, "chained list page aligned");
              continue;
            end
          end
          check(value % 4096 == 0, "list entry page aligned");
          entries.push_back(value);
          list += 8;
        end
      end

      // Transfer bytes through the walked pages against the content
      for (int c = 0; c <= cmd.nlb; c++) begin
        for (int line = 0; line < 64; line += 9) begin
          longint unsigned position = 64'(c) * 4096 + 64 * line;
          line_t seen;
          for (int b = 0; b < 64; b++) begin
            longint unsigned linear = cmd.prp1 % 4096 + position + b;
            longint unsigned page = linear / 4096 == 0 ? cmd.prp1 - cmd.prp1 % 4096 : entries[linear/4096];
            seen[b*8+:8] = mem.read_byte(page + linear % 4096);
          end
          check(seen == content_line(cmd.content[c], line), $sformatf(
                "PRP walk cmd %0d chunk %0d line %0d", n, c, line));
          check(host.read_chunk_line(cmd, c, line) == seen, "read_chunk_line");
        end
      end
    end
    check(chained > 0, "no PRP list was chained");
    $display("selftest: 60 PRP layouts walked, %0d chained lists", chained);
  endtask

  // Reads of distinct IDs issued back to back, with RREADY held high. The
  // beats are logged with their ID and cycle, and the cycle each address was
  // taken.
  task automatic timed_host_reads(longint unsigned addr[$], int unsigned len[$],
                                  output longint unsigned taken[$], output int unsigned ids[$],
                                  output longint unsigned cycles[$], output line_t data[$]);
    int unsigned beats = 0;
    foreach (len[i]) beats += len[i] + 1;
    taken.delete();
    ids.delete();
    cycles.delete();
    data.delete();
    host_if.rready = 1;
    fork
      begin
        foreach (addr[i]) begin
          @(negedge clk);
          host_if.arvalid = 1;
          host_if.arid = 20 + i;
          host_if.araddr = addr[i];
          host_if.arlen = len[i];
          host_if.arsize = 6;
          host_if.arburst = 1;
          forever begin
            #1;
            if (host_if.arready) break;
            @(negedge clk);
          end
          taken.push_back(tb_cycle);
        end
        @(negedge clk);
        host_if.arvalid = 0;
      end
      while (ids.size() < beats) begin
        @(negedge clk);
        #1;
        if (host_if.rvalid) begin
          ids.push_back(host_if.rid);
          cycles.push_back(tb_cycle);
          data.push_back(host_if.rdata);
        end
      end
    join
    @(negedge clk);
    host_if.rready = 0;
  endtask

  // Beats that are not where an in-order host puts them: burst after burst
  // in address order, each whole. With `latency` given, each burst must also
  // start at the later of its address plus the latency and the cycle after
  // the previous burst, and send a beat every cycle.
  function automatic int unsigned in_order_faults(
      longint unsigned taken[$], int unsigned len[$], int unsigned ids[$],
      longint unsigned cycles[$], int unsigned latency, bit timed, output int unsigned queued);
    int unsigned faults = 0;
    int unsigned beat = 0;
    longint unsigned free_cycle = 0;
    queued = 0;
    foreach (taken[i]) begin
      longint unsigned start = taken[i] + latency;
      if (free_cycle > start) begin
        start = free_cycle;
        queued++;
      end
      for (int b = 0; b <= len[i]; b++) begin
        if (beat >= ids.size() || ids[beat] != 20 + i) faults++;
        else if (timed && cycles[beat] != start + b) faults++;
        beat++;
      end
      free_cycle = start + len[i] + 1;
    end
    return faults;
  endfunction

  // In-order mode at a fixed latency: bursts in address order, each whole,
  // at the exact cycles. The same reads against the default host must show
  // a reordering, so the check is seen to fail.
  task automatic test_host_in_order();
    longint unsigned page = 64'h0000_0042_0000_0000;
    int unsigned latency = 40;
    int unsigned queued_total = 0;
    int unsigned faults;
    int unsigned queued;
    longint unsigned addrs[$];
    int unsigned lens[$];
    longint unsigned taken[$];
    int unsigned ids[$];
    longint unsigned cycles[$];
    line_t data[$];
    host_axi.set_read_order("in_order");
    host_axi.set_latency(latency);
    for (int round = 0; round < 4; round++) begin
      int unsigned beat = 0;
      addrs.delete();
      lens.delete();
      for (int r = 0; r < 8; r++) begin
        addrs.push_back(page + 64 * rng.range(0, 56));
        lens.push_back(rng.range(0, 7));
      end
      timed_host_reads(addrs, lens, taken, ids, cycles, data);
      faults = in_order_faults(taken, lens, ids, cycles, latency, 1, queued);
      check(faults == 0, $sformatf(
            "in-order host: %0d beats out of order or off their cycle", faults));
      queued_total += queued;
      foreach (addrs[i]) begin
        for (int b = 0; b <= lens[i]; b++) begin
          if (beat < data.size()) begin
            check(data[beat] == mem.read_line((addrs[i] & ~64'd63) + 64 * b), $sformatf(
                  "in-order host read %h beat %0d", addrs[i], b));
          end
          beat++;
        end
      end
    end
    check(queued_total > 0, "in-order host: no burst waited for the one before it");

    host_axi.set_read_order("any");
    host_axi.latency_min = 20;
    host_axi.latency_max = 120;
    timed_host_reads(addrs, lens, taken, ids, cycles, data);
    faults = in_order_faults(taken, lens, ids, cycles, 0, 0, queued);
    check(faults > 0, "in-order check missed the default host's reordering");
    $display(
        "selftest: in-order host at %0d cycles, %0d bursts queued behind another; default host %0d beats out of order",
        latency, queued_total, faults);
  endtask

  // Cycles from each read's address to its first beat, for reads on IDs 20
  // and up as timed_host_reads issues them
  function automatic void first_beat_latencies(longint unsigned taken[$], int unsigned ids[$],
                                               longint unsigned cycles[$],
                                               output longint unsigned latency[$]);
    latency.delete();
    foreach (taken[i]) begin
      longint unsigned arrival = 0;
      foreach (ids[beat]) begin
        if (ids[beat] == 20 + i) begin
          arrival = cycles[beat];
          break;
        end
      end
      check(arrival != 0, $sformatf("latency range: read %0d never answered", i));
      latency.push_back(arrival > taken[i] ? arrival - taken[i] : 0);
    end
  endfunction

  // Reads against a host latency range (+host_read_latency=MIN:MAX). Single
  // beats on 32 IDs, so a beat can wait behind at most 31 others past its
  // drawn latency. The latencies must lie in the range, spread over at least
  // half of it, and come back out of address order. The same spread check
  // against a fixed latency must fail, and in order the range keeps the
  // address order.
  task automatic test_host_read_latency_range();
    longint unsigned page = 64'h0000_0045_0000_0000;
    int unsigned low = 200;
    int unsigned high = 600;
    int unsigned reads = 32;
    int unsigned parsed_low;
    int unsigned parsed_high;
    int unsigned faults;
    int unsigned queued;
    longint unsigned addrs[$];
    int unsigned lens[$];
    longint unsigned taken[$];
    int unsigned ids[$];
    longint unsigned cycles[$];
    longint unsigned latency[$];
    longint unsigned sorted[$];
    longint unsigned fixed_spread;
    line_t data[$];

    host_axi.parse_latency("host_read_latency", "200:600", parsed_low, parsed_high);
    check(parsed_low == 200 && parsed_high == 600, $sformatf(
          "latency range: 200:600 parsed as %0d to %0d", parsed_low, parsed_high));
    host_axi.parse_latency("host_read_latency", "40", parsed_low, parsed_high);
    check(parsed_low == 40 && parsed_high == 40, $sformatf(
          "latency range: 40 parsed as %0d to %0d", parsed_low, parsed_high));

    for (int r = 0; r < reads; r++) begin
      addrs.push_back(page + 64 * rng.range(0, 63));
      lens.push_back(0);
    end

    // Reordered across IDs
    host_axi.set_read_order("any");
    host_axi.set_read_latency_range(low, high);
    timed_host_reads(addrs, lens, taken, ids, cycles, data);
    first_beat_latencies(taken, ids, cycles, latency);
    sorted = latency;
    sorted.sort();
    check(sorted[0] >= low && sorted[reads-1] <= high + reads - 1, $sformatf(
          "latency range: first beats after %0d to %0d cycles, expected %0d to %0d",
          sorted[0],
          sorted[reads-1],
          low,
          high + reads - 1
          ));
    check(sorted[reads-1] - sorted[0] >= (high - low) / 2, $sformatf(
          "latency range: first beats spread over %0d cycles only", sorted[reads-1] - sorted[0]));
    faults = in_order_faults(taken, lens, ids, cycles, 0, 0, queued);
    check(faults > 0, "latency range: reads came back in address order");
    foreach (ids[beat]) begin
      int unsigned read = ids[beat] - 20;
      if (read < reads) begin
        check(data[beat] == mem.read_line(addrs[read] & ~64'd63), $sformatf(
              "latency range: data of read %0d", read));
      end
    end
    $display(
        "selftest: host reads at %0d:%0d cycles, first beats after %0d to %0d cycles, %0d beats out of address order",
        low, high, sorted[0], sorted[reads-1], faults);

    // The spread check against a fixed latency
    host_axi.set_read_latency(400);
    timed_host_reads(addrs, lens, taken, ids, cycles, data);
    first_beat_latencies(taken, ids, cycles, latency);
    sorted = latency;
    sorted.sort();
    fixed_spread = sorted[reads-1] - sorted[0];
    check(fixed_spread < (high - low) / 2, $sformatf(
          "latency range: spread check passed a fixed latency (%0d cycles)", fixed_spread));

    // In order over the range
    host_axi.set_read_order("in_order");
    host_axi.set_read_latency_range(low, high);
    timed_host_reads(addrs, lens, taken, ids, cycles, data);
    first_beat_latencies(taken, ids, cycles, latency);
    sorted = latency;
    sorted.sort();
    faults = in_order_faults(taken, lens, ids, cycles, 0, 0, queued);
    check(faults == 0, $sformatf("latency range: %0d beats out of order in order", faults));
    check(sorted[0] >= low && sorted[reads-1] <= high + reads - 1, $sformatf(
          "latency range: in order, first beats after %0d to %0d cycles", sorted[0], sorted[reads-1]
          ));
    $display("selftest: in order at %0d:%0d cycles, first beats after %0d to %0d cycles", low,
             high, sorted[0], sorted[reads-1]);

    host_axi.set_read_order("any");
    host_axi.set_latency_range(20, 120);
  endtask

  // Two write bursts to the host whose W beats all go ahead of their
  // addresses, while the model holds AWREADY low for `delay` cycles after
  // each address is offered. The handshakes are read from the model's own
  // counts, as in held_data_bursts.
  task automatic test_host_aw_delay();
    cbg_axi_write_order order = host_axi.write_order;
    longint unsigned page = 64'h0000_0044_0000_0000;
    int unsigned delay = 50;
    int unsigned length = 4;
    longint unsigned offered[2];
    longint unsigned taken[2];
    longint unsigned data_done = 0;
    int unsigned after_all_data;
    line_t data[2][$];
    for (int burst = 0; burst < 2; burst++) begin
      for (int beat = 0; beat < length; beat++) data[burst].push_back({8{rng.next()}});
    end
    host_axi.aw_delay = delay;
    after_all_data = host_axi.aw_after_all_data;
    host_axi.aw_ready_percent = 100;
    host_axi.w_ready_percent = 100;
    order.clear();
    host_if.bready = 1;
    @(posedge clk);
    #1;
    fork
      begin
        longint unsigned addresses_seen;
        for (int burst = 0; burst < 2; burst++) begin
          addresses_seen = order.aw_taken;
          host_if.awvalid = 1;
          host_if.awid = 30 + burst;
          host_if.awaddr = page + 4096 * burst;
          host_if.awlen = length - 1;
          host_if.awsize = 6;
          host_if.awburst = 1;
          offered[burst] = tb_cycle;
          do begin
            @(posedge clk);
            #1;
          end while (order.aw_taken == addresses_seen);
          taken[burst] = tb_cycle;
        end
        host_if.awvalid = 0;
      end
      begin
        int unsigned beats_seen;
        for (int beat = 0; beat < 2 * length; beat++) begin
          beats_seen = order.w_beats + 64 * int'(order.w_bursts);
          host_if.wvalid = 1;
          host_if.wdata = data[beat/length][beat%length];
          host_if.wstrb = '1;
          host_if.wlast = beat % length == length - 1;
          do begin
            @(posedge clk);
            #1;
          end while (order.w_beats + 64 * int'(order.w_bursts) == beats_seen);
        end
        host_if.wvalid = 0;
        data_done = tb_cycle;
      end
    join
    repeat (300) @(negedge clk);
    host_if.bready = 0;
    check(host_axi.outstanding() == 0, "host AW delay: writes not answered");
    check(data_done < taken[0], "host AW delay: write data not all taken ahead of the addresses");
    after_all_data = host_axi.aw_after_all_data - after_all_data;
    check(after_all_data == 2, $sformatf(
          "host AW delay: %0d addresses after all their data", after_all_data));
    foreach (taken[burst]) begin
      longint unsigned waited = taken[burst] - offered[burst];
      check(waited == delay + 1, $sformatf(
            "host AW delay: address %0d taken after %0d", burst, waited));
      foreach (data[burst][beat]) begin
        check(mem.read_line(page + 4096 * burst + 64 * beat) == data[burst][beat], $sformatf(
              "host AW delay: burst %0d beat %0d", burst, beat));
      end
    end
    host_axi.aw_delay = 0;
    host_axi.aw_ready_percent = 80;
    host_axi.w_ready_percent = 80;
    $display("selftest: host AWREADY held %0d cycles with the data of two bursts taken first",
             delay);
  endtask

  // The same on the DRAM port, with line bursts
  task automatic test_dram_aw_delay();
    cbg_axi_write_order order = dram.write_order;
    longint unsigned base = 64'h0000_0010_0000;
    int unsigned delay = 50;
    longint unsigned offered[2];
    longint unsigned taken[2];
    longint unsigned data_done = 0;
    int unsigned after_all_data;
    logic [255:0] data[2][2];
    foreach (data[burst, beat]) data[burst][beat] = {4{rng.next()}};
    dram.aw_delay  = delay;
    after_all_data = dram.aw_after_all_data;
    order.clear();
    dram_if.bready = 1;
    @(posedge clk);
    #1;
    fork
      begin
        longint unsigned addresses_seen;
        for (int burst = 0; burst < 2; burst++) begin
          addresses_seen = order.aw_taken;
          dram_if.awvalid = 1;
          dram_if.awid = 40 + burst;
          dram_if.awaddr = base + 64 * burst;
          dram_if.awlen = 1;
          dram_if.awsize = 5;
          dram_if.awburst = 1;
          offered[burst] = tb_cycle;
          do begin
            @(posedge clk);
            #1;
          end while (order.aw_taken == addresses_seen);
          taken[burst] = tb_cycle;
        end
        dram_if.awvalid = 0;
      end
      begin
        int unsigned beats_seen;
        for (int beat = 0; beat < 4; beat++) begin
          beats_seen = order.w_beats + 64 * int'(order.w_bursts);
          dram_if.wvalid = 1;
          dram_if.wdata = data[beat/2][beat%2];
          dram_if.wstrb = '1;
          dram_if.wlast = beat % 2 == 1;
          do begin
            @(posedge clk);
            #1;
          end while (order.w_beats + 64 * int'(order.w_bursts) == beats_seen);
        end
        dram_if.wvalid = 0;
        data_done = tb_cycle;
      end
    join
    repeat (300) @(negedge clk);
    dram_if.bready = 0;
    check(dram.outstanding() == 0, "dram AW delay: writes not answered");
    check(data_done < taken[0], "dram AW delay: write data not all taken ahead of the addresses");
    after_all_data = dram.aw_after_all_data - after_all_data;
    check(after_all_data == 2, $sformatf(
          "dram AW delay: %0d addresses after all their data", after_all_data));
    foreach (taken[burst]) begin
      longint unsigned waited = taken[burst] - offered[burst];
      check(waited == delay + 1, $sformatf(
            "dram AW delay: address %0d taken after %0d", burst, waited));
      check(dram.peek_line(base + 64 * burst) == {data[burst][1], data[burst][0]}, $sformatf(
            "dram AW delay: line %0d", burst));
    end
    dram.aw_delay = 0;
    $display("selftest: dram AWREADY held %0d cycles with the data of two lines taken first",
             delay);
  endtask

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    mem = new(rng.fork_child());
    host_axi = new(host_if, mem, rng.fork_child());
    dram = new(dram_if, rng.fork_child());
    flash = new(flash_if, rng.fork_child());
    dram.jitter = 30;
    host_axi.reset();
    dram.reset();
    flash.reset();
    {host_if.awvalid, host_if.wvalid, host_if.bready, host_if.arvalid, host_if.rready, host_if.msix_valid} = '0;
    {dram_if.awvalid, dram_if.wvalid, dram_if.bready, dram_if.arvalid, dram_if.rready} = '0;
    {flash_if.cmd_valid, flash_if.cpl_ready, flash_if.wr_tvalid, flash_if.rd_tready} = '0;
    host_axi.in_reset = 0;
    dram.in_reset = 0;
    flash.in_reset = 0;
    fork
      host_axi.run();
      dram.run();
      flash.run();
    join_none
    test_host();
    test_write_order();
    test_dram();
    test_flash();
    test_store();
    test_prps();
    test_image();
    test_host_in_order();
    test_host_aw_delay();
    test_dram_aw_delay();
    test_host_read_latency_range();
    if (errors == 0) $display("TEST PASSED");
    else $error("selftest: %0d errors", errors);
    $finish;
  end

  initial begin
    #4_000_000;
    $fatal(1, "selftest: watchdog");
  end
endmodule
