// Card DRAM: AXI4 slave with settable latency, reordering by ID and a backdoor

class cbg_dram_burst;
  int unsigned id;
  longint unsigned addr;
  int unsigned len;
  int unsigned beat;
  longint unsigned due;
  bit error;
  logic [1:0] resp;
  logic [255:0] data[$];
endclass

class cbg_dram_model;
  virtual cbg_daxi_if #(.IdW(6)) vif;
  cbg_rng rng;

  // Knobs
  int unsigned latency = 60;
  int unsigned jitter = 0;
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  bit reorder = 1;
  longint unsigned error_addr[$];

  // Cycles AWREADY stays low once an address is offered (+dram_aw_hold=N).
  // W beats are still taken meanwhile.
  int unsigned aw_delay;
  bit aw_offer_open;
  longint unsigned aw_offered;

  // Random error responses on line reads and writes, SLVERR or DECERR
  int unsigned read_error_percent = 0;
  int unsigned write_error_percent = 0;
  int unsigned error_limit = 0;
  int unsigned error_spacing = 0;
  int unsigned errors_injected;
  longint unsigned error_cycles[$];
  longint unsigned read_error_addrs[$];
  bit write_error_lines[longint unsigned];

  // Image as acknowledged: a word with writes still waiting for their
  // response reads as the last acknowledged value
  logic [255:0] acked_value[longint unsigned];
  int unsigned pending_writes[longint unsigned];
  cbg_dram_burst resp_current;

  logic [255:0] words[longint unsigned];
  bit in_reset = 1;
  cbg_dram_burst reads[$];
  cbg_dram_burst read_current;
  cbg_dram_burst write_addr[$];
  logic [255:0] write_data[$];
  logic [31:0] write_strobe[$];
  bit write_last[$];
  cbg_dram_burst write_resp[$];
  bit read_hold;
  bit resp_hold;
  int unsigned line_reads;
  int unsigned line_writes;
  int unsigned reordered;

  // Write addresses taken after every W beat of their burst
  int unsigned aw_after_all_data;

  // Master obligations, and the ready mode from +dram_ready_mode
  cbg_axi_write_order write_order;
  cbg_hold_check aw_hold;
  cbg_hold_check w_hold;
  cbg_hold_check ar_hold;

  function new(virtual cbg_daxi_if #(.IdW(6)) vif, cbg_rng rng);
    this.vif = vif;
    this.rng = rng;
    write_order = new("dram write", "dram_ready_mode");
    aw_hold = new("dram AW");
    w_hold = new("dram W");
    ar_hold = new("dram AR");
    void'($value$plusargs("dram_aw_hold=%d", aw_delay));
  endfunction

  function void reset();
    reads.delete();
    read_current = null;
    write_addr.delete();
    write_data.delete();
    write_strobe.delete();
    write_last.delete();
    write_resp.delete();
    read_hold = 0;
    resp_hold = 0;
    resp_current = null;
    aw_offer_open = 0;
    acked_value.delete();
    pending_writes.delete();
    write_order.clear();
    aw_hold.clear();
    w_hold.clear();
    ar_hold.clear();
    vif.arready = 0;
    vif.awready = 0;
    vif.wready = 0;
    vif.rvalid = 0;
    vif.rlast = 0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.bvalid = 0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  // Backdoor
  // The 64-byte line holding addr had a write refused, so its update is lost
  function bit write_lost(longint unsigned addr);
    return write_error_lines.exists(addr & ~64'd63);
  endfunction

  function logic [255:0] peek_word(longint unsigned addr);
    longint unsigned index = addr >> 5;
    return words.exists(index) ? words[index] : '0;
  endfunction

  function logic [255:0] peek_acked_word(longint unsigned addr);
    longint unsigned index = addr >> 5;
    if (pending_writes.exists(index)) return acked_value[index];
    return peek_word(addr);
  endfunction

  function logic [63:0] peek_acked_qword(longint unsigned addr);
    logic [255:0] word = peek_acked_word(addr);
    return word[(addr%32)/8*64+:64];
  endfunction

  function void poke_word(longint unsigned addr, logic [255:0] value);
    words[addr>>5] = value;
  endfunction

  function cbg_pkg::line_t peek_line(longint unsigned addr);
    return {peek_word((addr & ~64'd63) + 32), peek_word(addr & ~64'd63)};
  endfunction

  function void poke_line(longint unsigned addr, cbg_pkg::line_t value);
    poke_word(addr & ~64'd63, value[255:0]);
    poke_word((addr & ~64'd63) + 32, value[511:256]);
  endfunction

  function logic [63:0] peek_qword(longint unsigned addr);
    logic [255:0] word = peek_word(addr);
    return word[(addr%32)/8*64+:64];
  endfunction

  function void poke_qword(longint unsigned addr, logic [63:0] value);
    logic [255:0] word = peek_word(addr);
    word[(addr%32)/8*64+:64] = value;
    poke_word(addr, word);
  endfunction

  function logic [127:0] peek_entry16(longint unsigned addr);
    return {peek_qword(addr + 8), peek_qword(addr)};
  endfunction

  function void clear_range(longint unsigned base, longint unsigned bytes);
    for (longint unsigned addr = base; addr < base + bytes; addr += 32) words.delete(addr >> 5);
  endfunction

  function bit hits_error(longint unsigned addr, int unsigned len);
    foreach (error_addr[i]) begin
      if (error_addr[i] >= addr && error_addr[i] < addr + 32 * (len + 1)) return 1;
    end
    return 0;
  endfunction

  function bit draw_error(int unsigned percent);
    if (percent == 0 || errors_injected >= error_limit) return 0;
    if (error_cycles.size() > 0 && tb_cycle < error_cycles[$] + error_spacing) return 0;
    return rng.chance(percent);
  endfunction

  function logic [1:0] error_kind();
    return rng.chance(50) ? 2'b10 : 2'b11;
  endfunction

  // A failed write leaves the line as it was, so its address is kept for
  // the checks that must allow a lost update
  function void note_error(longint unsigned addr, bit is_write);
    errors_injected++;
    error_cycles.push_back(tb_cycle);
    if (is_write) write_error_lines[addr&~64'd63] = 1;
    else read_error_addrs.push_back(addr);
  endfunction

  // Any error response given between two cycles
  function bit error_between(longint unsigned first, longint unsigned last);
    foreach (error_cycles[i]) if (error_cycles[i] >= first && error_cycles[i] <= last) return 1;
    return 0;
  endfunction

  function int pick(ref cbg_dram_burst bursts[$]);
    int candidates[$];
    bit seen[int unsigned];
    foreach (bursts[i]) begin
      if (!seen.exists(bursts[i].id)) begin
        seen[bursts[i].id] = 1;
        if (bursts[i].due <= tb_cycle) candidates.push_back(i);
      end
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function void check_burst(string channel, longint unsigned addr, int unsigned len,
                            logic [2:0] size, logic [1:0] burst);
    if (size != 3'd5 || burst != 2'd1) begin
      $error("dram %s: size %0d burst %0d, expected 32-byte INCR", channel, size, burst);
    end
    if (addr % 64 != 0 || len != 1) begin
      $error("dram %s: address %h len %0d, expected one 64-byte line", channel, addr, len);
    end
    if ((addr % 4096) + 32 * (len + 1) > 4096) begin
      $error("dram %s: burst at %h len %0d crosses 4 KiB", channel, addr, len);
    end
  endfunction

  function void drive();
    int index;
    vif.arready = !in_reset && rng.chance(ar_ready_percent);
    vif.awready = !in_reset && rng.chance(aw_ready_percent);
    vif.wready  = !in_reset && rng.chance(w_ready_percent);
    apply_ready_rules();
    if (!read_hold) begin
      vif.rvalid = 0;
      if (!in_reset) begin
        if (read_current == null) begin
          index = pick(reads);
          if (index >= 0) begin
            if (index > 0) reordered++;
            read_current = reads[index];
            reads.delete(index);
          end
        end
        if (read_current != null) begin
          vif.rvalid = 1;
          vif.rid = read_current.id[5:0];
          // An error response carries junk, so a master that ignores RRESP
          // uses wrong metadata and the image checks see it
          vif.rdata = read_current.error ? {4{mix64(tb_cycle)}} :
              peek_word(read_current.addr + 32 * read_current.beat);
          vif.rresp = read_current.error ? read_current.resp : 2'b00;
          vif.rlast = read_current.beat == read_current.len;
        end
      end
    end
    if (!resp_hold) begin
      vif.bvalid = 0;
      if (!in_reset) begin
        index = pick(write_resp);
        if (index >= 0) begin
          vif.bvalid = 1;
          vif.bid = write_resp[index].id[5:0];
          vif.bresp = write_resp[index].error ? write_resp[index].resp : 2'b00;
          resp_current = write_resp[index];
          write_resp.delete(index);
        end
      end
    end
  endfunction

  // Only ever clears a ready. WREADY goes first, as AWREADY can depend on it.
  function void apply_ready_rules();
    if (!write_order.w_allowed(vif.awvalid)) vif.wready = 0;
    if (!write_order.aw_allowed(vif.wvalid, vif.wready)) vif.awready = 0;
    if (aw_delay != 0 && vif.awvalid === 1'b1) begin
      if (!aw_offer_open) begin
        aw_offer_open = 1;
        aw_offered = tb_cycle;
      end
      if (tb_cycle < aw_offered + aw_delay) vif.awready = 0;
    end
  endfunction

  function void sample ();
    read_hold = 0;
    resp_hold = 0;
    if (in_reset) return;
    aw_hold.check(vif.awvalid, vif.awready, {
                  vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst});
    w_hold.check(vif.wvalid, vif.wready, {vif.wdata, vif.wstrb, vif.wlast});
    ar_hold.check(vif.arvalid, vif.arready, {
                  vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst});
    write_order.sample(vif.awvalid, vif.awready, vif.awlen, vif.wvalid, vif.wready, vif.wlast);
    read_hold = vif.rvalid && !vif.rready;
    resp_hold = vif.bvalid && !vif.bready;
    if (vif.bvalid && vif.bready && resp_current != null) begin
      acknowledge(resp_current);
      resp_current = null;
    end
    if (vif.arvalid && vif.arready) begin
      cbg_dram_burst burst = new();
      burst.id = vif.arid;
      burst.addr = vif.araddr;
      burst.len = vif.arlen;
      burst.due = tb_cycle + latency + rng.range(0, jitter);
      burst.error = hits_error(burst.addr, burst.len) || draw_error(read_error_percent);
      burst.resp = burst.error ? error_kind() : 2'b00;
      if (burst.error) note_error(burst.addr, 0);
      check_burst("read", burst.addr, burst.len, vif.arsize, vif.arburst);
      reads.push_back(burst);
      line_reads++;
    end
    if (vif.rvalid && vif.rready) begin
      read_current.beat++;
      if (read_current.beat > read_current.len) read_current = null;
    end
    if (vif.awvalid && vif.awready) begin
      cbg_dram_burst burst = new();
      int unsigned   beats_owed = vif.awlen + 1;
      aw_offer_open = 0;
      foreach (write_addr[i]) beats_owed += write_addr[i].len + 1;
      if (write_data.size() >= beats_owed) aw_after_all_data++;
      burst.id = vif.awid;
      burst.addr = vif.awaddr;
      burst.len = vif.awlen;
      burst.error = hits_error(burst.addr, burst.len) || draw_error(write_error_percent);
      burst.resp = burst.error ? error_kind() : 2'b00;
      if (burst.error) note_error(burst.addr, 1);
      check_burst("write", burst.addr, burst.len, vif.awsize, vif.awburst);
      write_addr.push_back(burst);
    end
    if (vif.wvalid && vif.wready) begin
      write_data.push_back(vif.wdata);
      write_strobe.push_back(vif.wstrb);
      write_last.push_back(vif.wlast);
    end
    while (write_addr.size() > 0 && write_data.size() > write_addr[0].len) begin
      cbg_dram_burst burst = write_addr.pop_front();
      for (int beat = 0; beat <= burst.len; beat++) begin
        logic [255:0] data = write_data.pop_front();
        logic [31:0] strobe = write_strobe.pop_front();
        bit last = write_last.pop_front();
        logic [255:0] word = peek_word(burst.addr + 32 * beat);
        if (last != (beat == burst.len))
          $error("dram write at %h: WLAST on beat %0d", burst.addr, beat);
        if (strobe != '1)
          $error("dram write at %h: strobes %h, expected all set", burst.addr, strobe);
        for (int i = 0; i < 32; i++) if (strobe[i]) word[i*8+:8] = data[i*8+:8];
        hold_acked(burst.addr + 32 * beat);
        burst.data.push_back(word);
        if (!burst.error) poke_word(burst.addr + 32 * beat, word);
      end
      burst.due = tb_cycle + latency / 2 + rng.range(0, jitter);
      write_resp.push_back(burst);
      line_writes++;
    end
  endfunction

  function void hold_acked(longint unsigned addr);
    longint unsigned index = addr >> 5;
    if (!pending_writes.exists(index)) begin
      pending_writes[index] = 0;
      acked_value[index] = peek_word(addr);
    end
    pending_writes[index]++;
  endfunction

  function void acknowledge(cbg_dram_burst burst);
    foreach (burst.data[beat]) begin
      longint unsigned index = (burst.addr >> 5) + beat;
      if (!pending_writes.exists(index)) continue;
      if (!burst.error) acked_value[index] = burst.data[beat];
      if (--pending_writes[index] == 0) begin
        pending_writes.delete(index);
        acked_value.delete(index);
      end
    end
  endfunction

  function int unsigned outstanding();
    return reads.size() + (read_current != null) + write_addr.size() + write_resp.size();
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      drive();
      #1;

      // Again at the sample point, as a reset that ends at the falling edge
      // raises every ready after drive may have run
      apply_ready_rules();
      sample ();
    end
  endtask
endclass
