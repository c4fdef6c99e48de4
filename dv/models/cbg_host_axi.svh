// Host AXI4 slave with random latency, back-pressure, reordering and errors

class cbg_axi_burst;
  int unsigned id;
  longint unsigned addr;
  int unsigned len;
  int unsigned beat;
  longint unsigned due;
  longint unsigned issued;
  longint unsigned done;
  bit error;
  cbg_pkg::line_t data[$];
  logic [63:0] strobe[$];
endclass

virtual class cbg_write_listener;
  pure virtual function void visible(longint unsigned addr, cbg_pkg::line_t data,
                                     logic [63:0] strobe);
  pure virtual function void interrupt(int unsigned vector, longint unsigned made);
endclass

class cbg_host_axi;
  virtual cbg_haxi_if vif;
  cbg_host_mem mem;
  cbg_rng rng;
  cbg_write_listener listener;

  // Knobs
  int unsigned ar_ready_percent = 80;
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 80;
  int unsigned b_ready_percent = 100;
  int unsigned msix_ready_percent = 90;
  int unsigned latency_min = 20;
  int unsigned latency_max = 120;
  bit interleave = 1;

  // Reads answered in the order their addresses were taken, each burst whole
  // (+host_read_order=in_order). +host_latency=N fixes the latency of reads
  // and write responses at N cycles, and +host_read_latency=N that of reads
  // alone. Either also takes a range, MIN:MAX, from which each burst draws
  // its own latency.
  bit in_order;
  bit read_latency_set;
  int unsigned read_latency_min;
  int unsigned read_latency_max;

  // Cycles AWREADY stays low once an address is offered (+host_aw_hold=N).
  // W beats are still taken meanwhile.
  int unsigned aw_delay;
  bit aw_offer_open;
  longint unsigned aw_offered;
  longint unsigned error_low[$];
  longint unsigned error_high[$];

  // Errors only for reads on IDs id_error_first to id_error_last
  longint unsigned id_error_low[$];
  longint unsigned id_error_high[$];
  int unsigned id_error_first;
  int unsigned id_error_last;

  // Reads that touch these ranges take slow_latency cycles
  longint unsigned slow_low[$];
  longint unsigned slow_high[$];
  int unsigned slow_latency = 3000;

  // Completed reads, kept while log_reads is set
  bit log_reads;
  cbg_axi_burst read_log[$];

  // AW cycle of the write being made visible
  longint unsigned visible_issued;

  bit in_reset = 1;
  cbg_axi_burst reads[$];
  cbg_axi_burst read_current;
  cbg_axi_burst write_addr[$];
  cbg_pkg::line_t write_data[$];
  logic [63:0] write_strobe[$];
  bit write_last[$];
  cbg_axi_burst write_resp[$];
  cbg_axi_burst resp_current;
  bit read_hold;
  bit resp_hold;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned errors_injected;
  int unsigned read_switches;
  int unsigned last_read_id = 'hffff;

  // Write addresses taken after every W beat of their burst
  int unsigned aw_after_all_data;

  // MSI-X request waiting for ready, and the cycle it was first offered
  bit msix_waiting;
  longint unsigned msix_made;

  // Reads on the IDs of SQE fetches, in the order they were accepted
  bit log_fetches;
  cbg_axi_burst fetches[$];

  // Their read beats in arrival order, while log_fetches is set
  cbg_axi_burst fetch_beats[$];
  longint unsigned fetch_beat_arrivals[$];
  longint unsigned fetch_beat_addrs[$];

  // Master obligations, and the ready mode from +host_ready_mode
  cbg_axi_write_order write_order;
  cbg_hold_check aw_hold;
  cbg_hold_check w_hold;
  cbg_hold_check ar_hold;
  cbg_hold_check msix_hold;

  function new(virtual cbg_haxi_if vif, cbg_host_mem mem, cbg_rng rng);
    string read_order;
    string latency;
    int unsigned low;
    int unsigned high;
    this.vif = vif;
    this.mem = mem;
    this.rng = rng;
    write_order = new("host write", "host_ready_mode");
    aw_hold = new("host AW");
    w_hold = new("host W");
    ar_hold = new("host AR");
    msix_hold = new("MSI-X");
    if ($value$plusargs("host_read_order=%s", read_order)) set_read_order(read_order);
    if ($value$plusargs("host_latency=%s", latency)) begin
      parse_latency("host_latency", latency, low, high);
      set_latency_range(low, high);
    end
    if ($value$plusargs("host_read_latency=%s", latency)) begin
      parse_latency("host_read_latency", latency, low, high);
      set_read_latency_range(low, high);
    end
    void'($value$plusargs("host_aw_hold=%d", aw_delay));
  endfunction

  function void set_read_order(string order);
    case (order)
      "any": in_order = 0;
      "in_order": in_order = 1;
      default: $fatal(1, "host AXI: unknown read order %s", order);
    endcase
  endfunction

  // N or MIN:MAX, in cycles
  function void parse_latency(string knob, string text, output int unsigned low,
                              output int unsigned high);
    int colon = -1;
    bit digits = text.len() > 0;
    for (int i = 0; i < text.len(); i++) begin
      byte character = text[i];
      if (character == ":" && colon < 0 && i > 0 && i < text.len() - 1) colon = i;
      else if (character < "0" || character > "9") digits = 0;
    end
    if (!digits) $fatal(1, "host AXI: +%s=%s is not N or MIN:MAX", knob, text);
    if (colon < 0) begin
      low  = text.atoi();
      high = low;
    end else begin
      low  = text.substr(0, colon - 1).atoi();
      high = text.substr(colon + 1, text.len() - 1).atoi();
    end
    if (low > high) $fatal(1, "host AXI: +%s=%s has MIN above MAX", knob, text);
  endfunction

  function void set_latency(int unsigned cycles);
    set_latency_range(cycles, cycles);
  endfunction

  function void set_latency_range(int unsigned low, int unsigned high);
    latency_min = low;
    latency_max = high;
    read_latency_set = 0;
  endfunction

  function void set_read_latency(int unsigned cycles);
    set_read_latency_range(cycles, cycles);
  endfunction

  function void set_read_latency_range(int unsigned low, int unsigned high);
    read_latency_set = 1;
    read_latency_min = low;
    read_latency_max = high;
  endfunction

  function void reset();
    reads.delete();
    read_current = null;
    write_addr.delete();
    write_data.delete();
    write_strobe.delete();
    write_last.delete();
    write_resp.delete();
    resp_current = null;
    read_hold = 0;
    resp_hold = 0;
    msix_waiting = 0;
    aw_offer_open = 0;
    write_order.clear();
    aw_hold.clear();
    w_hold.clear();
    ar_hold.clear();
    msix_hold.clear();
    vif.msix_ready = 0;
    vif.arready = 0;
    vif.awready = 0;
    vif.wready = 0;
    vif.rvalid = 0;
    vif.bvalid = 0;
    vif.rlast = 0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  function bit hits_error(longint unsigned addr, int unsigned len);
    longint unsigned last = (addr & ~64'd63) + 64 * (len + 1) - 1;
    foreach (error_low[i]) begin
      if (addr <= error_high[i] && last >= error_low[i]) return 1;
    end
    return 0;
  endfunction

  function bit hits_id_error(longint unsigned addr, int unsigned len = 0);
    longint unsigned last = (addr & ~64'd63) + 64 * (len + 1) - 1;
    foreach (id_error_low[i]) begin
      if (addr <= id_error_high[i] && last >= id_error_low[i]) return 1;
    end
    return 0;
  endfunction

  function bit hits_slow(longint unsigned addr, int unsigned len);
    longint unsigned last = (addr & ~64'd63) + 64 * (len + 1) - 1;
    foreach (slow_low[i]) begin
      if (addr <= slow_high[i] && last >= slow_low[i]) return 1;
    end
    return 0;
  endfunction

  function void check_burst(string channel, longint unsigned addr, int unsigned len,
                            logic [2:0] size, logic [1:0] burst);
    longint unsigned first = addr & ~64'd63;
    if (size != 3'd6 || burst != 2'd1) begin
      $error("host %s: size %0d burst %0d, expected 64-byte INCR", channel, size, burst);
    end
    if ((first % 4096) + 64 * (len + 1) > 4096) begin
      $error("host %s: burst at %h len %0d crosses a 4 KiB boundary", channel, addr, len);
    end
    if (addr % 4 != 0) $error("host %s: address %h is not dword aligned", channel, addr);
  endfunction

  // Oldest burst of each ID whose latency has passed
  function int pick(ref cbg_axi_burst bursts[$]);
    int candidates[$];
    bit seen[int unsigned];
    foreach (bursts[i]) begin
      if (!seen.exists(bursts[i].id)) begin
        seen[bursts[i].id] = 1;
        if (bursts[i].due <= tb_cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  // In-order reads: the oldest read once its latency has passed
  function int pick_oldest(ref cbg_axi_burst bursts[$]);
    return (bursts.size() > 0 && bursts[0].due <= tb_cycle) ? 0 : -1;
  endfunction

  function void drive();
    int index;
    vif.arready = !in_reset && rng.chance(ar_ready_percent);
    vif.awready = !in_reset && rng.chance(aw_ready_percent);
    vif.wready = !in_reset && rng.chance(w_ready_percent);
    vif.msix_ready = !in_reset && rng.chance(msix_ready_percent);
    apply_ready_rules();

    // Read data: hold an unaccepted beat, else pick a burst
    if (!read_hold) begin
      vif.rvalid = 0;
      if (!in_reset) begin
        if (read_current == null || interleave) begin
          index = in_order ? pick_oldest(reads) : pick(reads);
          read_current = (index >= 0) ? reads[index] : null;
        end
        if (read_current != null) begin
          vif.rvalid = 1;
          vif.rid = read_current.id[7:0];
          vif.rdata = read_current.error ? {8{mix64(tb_cycle)}} :
              mem.read_line((read_current.addr & ~64'd63) + 64 * read_current.beat);
          vif.rresp = read_current.error ? 2'b10 : 2'b00;
          vif.rlast = read_current.beat == read_current.len;
        end
      end
    end

    // Write responses: a write becomes visible when its response is issued
    if (!resp_hold) begin
      vif.bvalid = 0;
      if (!in_reset && rng.chance(b_ready_percent)) begin
        index = pick(write_resp);
        if (index >= 0) begin
          resp_current = write_resp[index];
          write_resp.delete(index);
          visible_issued = resp_current.issued;
          if (!resp_current.error) begin
            foreach (resp_current.data[i]) begin
              longint unsigned line_addr = (resp_current.addr & ~64'd63) + 64 * i;
              mem.write_line(line_addr, resp_current.data[i], resp_current.strobe[i]);
              if (listener != null) begin
                listener.visible(line_addr, resp_current.data[i], resp_current.strobe[i]);
              end
            end
          end
          vif.bvalid = 1;
          vif.bid = resp_current.id[7:0];
          vif.bresp = resp_current.error ? 2'b10 : 2'b00;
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
    msix_hold.check(vif.msix_valid, vif.msix_ready, vif.msix_vector);
    write_order.sample(vif.awvalid, vif.awready, vif.awlen, vif.wvalid, vif.wready, vif.wlast);
    read_hold = vif.rvalid && !vif.rready;
    resp_hold = vif.bvalid && !vif.bready;
    if (vif.msix_valid === 1'b1 && !msix_waiting) begin
      msix_waiting = 1;
      msix_made = tb_cycle;
    end
    if (vif.msix_valid && vif.msix_ready) begin
      msix_waiting = 0;
      if (listener != null) listener.interrupt(vif.msix_vector, msix_made);
    end
    if (vif.arvalid && vif.arready) begin
      cbg_axi_burst burst = new();
      burst.id = vif.arid;
      burst.addr = vif.araddr;
      burst.len = vif.arlen;
      burst.due = tb_cycle + (read_latency_set ? rng.range(read_latency_min, read_latency_max) :
                              rng.range(latency_min, latency_max));
      burst.issued = tb_cycle;
      burst.error = hits_error(burst.addr, burst.len) ||
          (burst.id inside {[id_error_first : id_error_last]} &&
           hits_id_error(burst.addr, burst.len));
      if (hits_slow(burst.addr, burst.len)) burst.due = tb_cycle + slow_latency;
      if (burst.error) errors_injected++;
      check_burst("read", burst.addr, burst.len, vif.arsize, vif.arburst);
      reads.push_back(burst);
      if (log_fetches && burst.id >= 128) fetches.push_back(burst);
    end
    if (vif.rvalid && vif.rready) begin
      if (last_read_id != 'hffff && last_read_id != read_current.id && read_current.beat != 0)
        read_switches++;
      last_read_id = read_current.id;
      if (log_fetches && read_current.id >= 128) begin
        fetch_beats.push_back(read_current);
        fetch_beat_arrivals.push_back(tb_cycle);
        fetch_beat_addrs.push_back((read_current.addr & ~64'd63) + 64 * read_current.beat);
      end
      read_current.beat++;
      if (read_current.beat > read_current.len) begin
        read_current.done = tb_cycle;
        if (log_reads) read_log.push_back(read_current);
        foreach (reads[i]) begin
          if (reads[i] == read_current) begin
            reads.delete(i);
            break;
          end
        end
        read_current = null;
        reads_done++;
      end
    end
    if (vif.awvalid && vif.awready) begin
      cbg_axi_burst burst = new();
      int unsigned  beats_owed = vif.awlen + 1;
      aw_offer_open = 0;
      foreach (write_addr[i]) beats_owed += write_addr[i].len + 1;
      if (write_data.size() >= beats_owed) aw_after_all_data++;
      burst.id = vif.awid;
      burst.addr = vif.awaddr;
      burst.len = vif.awlen;
      burst.issued = tb_cycle;
      burst.error = hits_error(burst.addr, burst.len);
      if (burst.error) errors_injected++;
      check_burst("write", burst.addr, burst.len, vif.awsize, vif.awburst);
      write_addr.push_back(burst);
    end
    if (vif.wvalid && vif.wready) begin
      write_data.push_back(vif.wdata);
      write_strobe.push_back(vif.wstrb);
      write_last.push_back(vif.wlast);
    end
    if (vif.bvalid && vif.bready) begin
      resp_current = null;
      writes_done++;
    end
    assemble_writes();
  endfunction

  // Pair write data with addresses in order, checking WLAST and strobes
  function void assemble_writes();
    while (write_addr.size() > 0 && write_data.size() > write_addr[0].len) begin
      cbg_axi_burst burst = write_addr.pop_front();
      for (int beat = 0; beat <= burst.len; beat++) begin
        logic [63:0] strobe = write_strobe.pop_front();
        bit last = write_last.pop_front();
        if (last != (beat == burst.len)) begin
          $error("host write at %h: WLAST %0d on beat %0d of %0d", burst.addr, last, beat,
                 burst.len + 1);
        end
        if (beat == 0 && (strobe & ~(~64'(0) << (burst.addr % 64))) != 0) begin
          $error("host write at %h: strobe %h below the start address", burst.addr, strobe);
        end
        burst.data.push_back(write_data.pop_front());
        burst.strobe.push_back(strobe);
      end
      burst.due = tb_cycle + rng.range(latency_min, latency_max);
      write_resp.push_back(burst);
    end
  endfunction

  function int unsigned outstanding();
    return reads.size() + write_addr.size() + write_resp.size() + (resp_current != null);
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
