// Issue stage of the metadata cache. It gives internal ops priority over the
// clients and lets a client request in only when the compare stage can take
// whatever it turns out to be without stalling: a miss needs an MSHR and a
// queue entry, a write-back request a write-back slot and a waiter. A read or
// write of a domain that has used up its room for misses is taken off its port
// into a waiting slot, so the requests behind it keep flowing.
module cbg_meta_cache_issue
  import cbg_pkg::*;
  import cbg_meta_cache_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type mc_req_t = cbg_pkg::mc_req_t,
    parameter type op_t = logic,
    localparam int unsigned Sets = Cfg.CacheBytes / LineBytes / Cfg.CacheWays,
    localparam int unsigned SetW = $clog2(Sets),
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned MshrW = $clog2(NumMshrs),
    localparam int unsigned Entries = 2 * NumMshrs,
    localparam int unsigned EntryW = $clog2(Entries),
    localparam int unsigned MshrCountW = $clog2(NumMshrs + 1),
    localparam int unsigned EntryCountW = $clog2(Entries + 1),
    localparam int unsigned SweepCountW = $clog2(SweepWaiters + 1)
) (
    input logic clk,
    input logic rst_n,
    input dom_cfg_t dom_cfg[Cfg.NumDomains],
    input logic req_valid[McNumClients],
    output logic req_ready[McNumClients],
    input mc_req_t req[McNumClients],

    // Internal ops
    input  logic                    sweep_active,
    input  logic                    replay_any,
    input  logic       [ MshrW-1:0] replay_index,
    input  logic       [EntryW-1:0] replay_entry,
    input  logic                    replay_client,
    input  logic       [       7:0] replay_id,
    input  mc_op_e                  replay_request,
    input  logic                    replay_error,
    input  logic                    fill_any,
    input  logic       [ MshrW-1:0] fill_index,
    input  logic                    fill_error,
    input  logic                    victim_any,
    input  logic       [ MshrW-1:0] victim_index,
    input  logic                    victim_write,
    input  line_addr_t              issue_line,
    input  dom_t                    issue_domain,
    input  logic                    scan_request,
    input  logic       [  SetW-1:0] scan_set,
    output logic                    replay_go,
    output logic                    fill_go,
    output logic                    victim_go,
    output logic                    clean_go,

    // Room left for what a client request may need
    input  logic                        s1_valid,
    input  op_t                         s1_op,
    input  logic                        s2_valid,
    input  op_t                         s2_op,
    input  logic     [McNumClients-1:0] rsp_credit,
    input  logic     [  MshrCountW-1:0] mshr_used,
    input  logic     [ EntryCountW-1:0] entry_used,
    input  logic     [  MshrCountW-1:0] domain_held  [Cfg.NumDomains],
    input  wb_mask_t                    wb_busy,
    output logic                        wb_reserve_ok,
    input  logic     [         SyncW:0] sync_used,
    input  logic     [ EntryCountW-1:0] sync_entries,
    input  logic     [ SweepCountW-1:0] sweep_used,
    output logic                        waiting,

    // New op
    output logic  s0_valid,
    output op_t   s0_op,
    output line_t s0_wdata
);

  logic                    client_priority;
  logic                    clients_open;
  logic [             1:0] pipe_clients;
  logic [             1:0] pipe_syncs;
  logic [             1:0] pipe_sweeps;
  logic [McNumClients-1:0] admit;
  logic [McNumClients-1:0] take;

  // Waiting slots, WaitDepth per port, slot s belonging to port s / WaitDepth
  localparam int unsigned WaitSlots = McNumClients * WaitDepth;
  localparam int unsigned Candidates = McNumClients + WaitSlots;

  logic [WaitSlots-1:0] wait_valid;
  mc_req_t wait_req[WaitSlots];
  logic [WaitSlots-1:0] wait_ok;
  logic [WaitSlots-1:0] wait_go;
  logic [WaitSlots-1:0] wait_fill;
  logic [WaitSlots-1:0] wait_load;
  logic [McNumClients-1:0] wait_take;
  logic [McNumClients-1:0] port_wait_ok;
  logic [McNumClients-1:0] port_wait_go;
  logic [McNumClients-1:0] line_clash;
  mc_req_t candidate[Candidates];
  logic [Candidates-1:0] room;
  logic [Candidates-1:0] enter_ok;

  assign replay_go = !sweep_active && replay_any;
  assign fill_go = !sweep_active && !replay_any && fill_any;
  assign victim_go = !sweep_active && !replay_any && !fill_any && victim_any;
  assign clean_go = !sweep_active && !replay_any && !fill_any && !victim_any && scan_request;
  assign clients_open = !sweep_active && !replay_any && !fill_any && !victim_any && !clean_go;

  // A write-back request reaches the compare stage two cycles after issue, and
  // each op ahead of it may take one write-back slot meanwhile.
  always_comb begin
    int free_slots;
    free_slots = 0;
    for (int slot = 0; slot < WbSlots; slot++) free_slots = free_slots + int'(!wb_busy[slot]);
    wb_reserve_ok = free_slots > int'(s1_valid) + int'(s2_valid);
  end

  // Client admission
  // A client op is let in only if an MSHR and a queue entry are left for it
  // even when every client op already in the pipeline turns out to miss, so
  // the compare stage never has to stall.
  assign pipe_clients = 2'(s1_valid && s1_op.op == OpClient) + 2'(s2_valid && s2_op.op == OpClient);
  assign pipe_syncs = 2'(s1_valid && s1_op.request == McWriteBack) +
      2'(s2_valid && s2_op.request == McWriteBack);
  assign pipe_sweeps = 2'(s1_valid && s1_op.op == OpClient && s1_op.request == McWriteBackAll) +
      2'(s2_valid && s2_op.op == OpClient && s2_op.request == McWriteBackAll);

  // A domain at its MSHR cap parks further misses, up to as many again as its
  // cap. Past that its reads and writes wait off the port, which is held only
  // when all waiting slots of the port are taken.
  always_comb begin
    for (int client = 0; client < McNumClients; client++) candidate[client] = req[client];
    for (int slot = 0; slot < WaitSlots; slot++) candidate[McNumClients+slot] = wait_req[slot];
    for (int index = 0; index < Candidates; index++) begin
      logic                  port;
      dom_t                  domain;
      logic [           5:0] cap;
      logic [MshrCountW+1:0] held;
      port = index < McNumClients ? 1'(index) : 1'((index - McNumClients) >> WaitW);
      domain = candidate[index].domain;
      cap = dom_cfg[domain].mshr_cap;
      held = (MshrCountW + 2)'(domain_held[domain]);
      if (s1_valid && s1_op.op == OpClient && s1_op.domain == domain) held = held + 1'b1;
      if (s2_valid && s2_op.op == OpClient && s2_op.domain == domain) held = held + 1'b1;
      case (candidate[index].op)
        McWriteBack:
        room[index] = wb_reserve_ok && 32'(sync_used) + 32'(sync_entries) + 32'(pipe_syncs) < SyncWaiters;
        McWriteBackAll: room[index] = 32'(sweep_used) + 32'(pipe_sweeps) < SweepWaiters;
        default: room[index] = cap == '0 || 32'(held) < 2 * 32'(cap);
      endcase
      enter_ok[index] = clients_open && rsp_credit[port] &&
          (32'(mshr_used) + 32'(pipe_clients) < NumMshrs) &&
          (32'(entry_used) + 32'(pipe_clients) < Entries) &&
          room[index];
    end
  end

  // Line order
  // A request may not pass a waiting request of its line, and a request goes
  // into a waiting slot only if the other port does not offer its line in the
  // same cycle, so that the two stay in the order they were taken.
  always_comb begin
    for (int client = 0; client < McNumClients; client++) begin
      line_addr_t line;
      line = req[client].addr[DramAddrW-1:OffsetW];
      line_clash[client] = 1'b0;
      if (req[client].op != McWriteBackAll) begin
        for (int slot = 0; slot < WaitSlots; slot++) begin
          if (wait_valid[slot] && wait_req[slot].addr[DramAddrW-1:OffsetW] == line) begin
            line_clash[client] = 1'b1;
          end
        end
      end
    end
  end

  // Lowest free slot of a port takes its request
  always_comb begin
    wait_fill = '0;
    for (int client = 0; client < McNumClients; client++) begin
      logic other_same;
      logic found;
      other_same = req_valid[1-client] && req[1-client].op != McWriteBackAll &&
          req[1-client].addr[DramAddrW-1:OffsetW] == req[client].addr[DramAddrW-1:OffsetW];
      found = 1'b0;
      for (int depth = 0; depth < WaitDepth; depth++) begin
        if (!found && !wait_valid[client*WaitDepth+depth]) begin
          wait_fill[client*WaitDepth+depth] = 1'b1;
          found = 1'b1;
        end
      end
      wait_take[client] = !sweep_active && found && !line_clash[client] && !other_same &&
          !room[client] && (req[client].op == McRead || req[client].op == McWrite);
    end
  end

  // Waiting requests enter ahead of the ports, alternating between the ports
  // and lowest slot first within one
  always_comb begin
    for (int slot = 0; slot < WaitSlots; slot++) begin
      wait_ok[slot] = wait_valid[slot] && enter_ok[McNumClients+slot];
    end
    for (int client = 0; client < McNumClients; client++) begin
      port_wait_ok[client] = wait_ok[client*WaitDepth+:WaitDepth] != '0;
    end
    port_wait_go[0] = port_wait_ok[0] && (client_priority == 1'b0 || !port_wait_ok[1]);
    port_wait_go[1] = port_wait_ok[1] && (client_priority == 1'b1 || !port_wait_ok[0]);
    wait_go = '0;
    for (int client = 0; client < McNumClients; client++) begin
      logic found;
      found = 1'b0;
      for (int depth = 0; depth < WaitDepth; depth++) begin
        if (port_wait_go[client] && !found && wait_ok[client*WaitDepth+depth]) begin
          wait_go[client*WaitDepth+depth] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int client = 0; client < McNumClients; client++) begin
      admit[client] = enter_ok[client] && wait_ok == '0 && !line_clash[client];
    end
  end

  // Ready of one port looks at the other port's valid, so that a lone
  // requester gets every cycle.
  assign req_ready[0] = (admit[0] && (client_priority == 1'b0 || !(req_valid[1] && admit[1]))) ||
      wait_take[0];
  assign req_ready[1] = (admit[1] && (client_priority == 1'b1 || !(req_valid[0] && admit[0]))) ||
      wait_take[1];

  always_comb begin
    for (int client = 0; client < McNumClients; client++) begin
      take[client] = req_valid[client] && req_ready[client] && !wait_take[client];
    end
  end

  // Waiting slots
  always_comb begin
    for (int slot = 0; slot < WaitSlots; slot++) begin
      wait_load[slot] = req_valid[slot>>WaitW] && wait_take[slot>>WaitW] && wait_fill[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= '0;
    end else begin
      for (int slot = 0; slot < WaitSlots; slot++) begin
        if (wait_go[slot]) wait_valid[slot] <= 1'b0;
        if (wait_load[slot]) wait_valid[slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WaitSlots; slot++) begin
      if (wait_load[slot]) wait_req[slot] <= req[slot>>WaitW];
    end
  end

  assign waiting = wait_valid != '0;

  // Op formation
  always_comb begin
    s0_valid = 1'b0;
    s0_op    = '0;
    s0_wdata = '0;
    if (replay_go) begin
      s0_valid      = 1'b1;
      s0_op.op      = OpReplay;
      s0_op.client  = replay_client;
      s0_op.id      = replay_id;
      s0_op.request = replay_request;
      s0_op.line    = issue_line;
      s0_op.domain  = issue_domain;
      s0_op.mshr    = replay_index;
      s0_op.entry   = replay_entry;
      s0_op.error   = replay_error;
    end else if (fill_go) begin
      s0_valid     = 1'b1;
      s0_op.op     = OpFill;
      s0_op.line   = issue_line;
      s0_op.domain = issue_domain;
      s0_op.mshr   = fill_index;
      s0_op.error  = fill_error;
    end else if (victim_go) begin
      s0_valid      = 1'b1;
      s0_op.op      = OpVictim;
      s0_op.request = victim_write ? McWrite : McRead;
      s0_op.line    = issue_line;
      s0_op.domain  = issue_domain;
      s0_op.mshr    = victim_index;
    end else if (clean_go) begin
      s0_valid   = 1'b1;
      s0_op.op   = OpClean;
      s0_op.line = LineAddrW'(scan_set);
    end else if (wait_go != '0) begin
      for (int slot = 0; slot < WaitSlots; slot++) begin
        if (wait_go[slot]) begin
          s0_valid      = 1'b1;
          s0_op.op      = OpClient;
          s0_op.client  = slot >= WaitDepth;
          s0_op.id      = wait_req[slot].id;
          s0_op.request = wait_req[slot].op;
          s0_op.line    = wait_req[slot].addr[DramAddrW-1:OffsetW];
          s0_op.domain  = wait_req[slot].domain;
          s0_wdata      = wait_req[slot].wdata;
        end
      end
    end else begin
      for (int client = 0; client < McNumClients; client++) begin
        if (take[client]) begin
          s0_valid      = 1'b1;
          s0_op.op      = OpClient;
          s0_op.client  = client[0];
          s0_op.id      = req[client].id;
          s0_op.request = req[client].op;
          s0_op.line    = req[client].addr[DramAddrW-1:OffsetW];
          s0_op.domain  = req[client].domain;
          s0_wdata      = req[client].wdata;
        end
      end
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_priority <= 1'b0;
    end else begin
      if (take[0] || port_wait_go[0]) client_priority <= 1'b1;
      if (take[1] || port_wait_go[1]) client_priority <= 1'b0;
    end
  end

  logic unused_ops;
  assign unused_ops = ^{s1_op.client, s1_op.id, s1_op.line, s1_op.mshr, s1_op.entry, s1_op.error,
      s2_op.client, s2_op.id, s2_op.line, s2_op.mshr, s2_op.entry, s2_op.error};

`ifndef SYNTHESIS
  for (genvar client = 0; client < McNumClients; client++) begin : g_client_checks
    assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> !req_ready[client])
    else $error("request taken during the tag sweep");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(take[0] && take[1]))
  else $error("both ports taken in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) wait_go != '0 |-> take == '0 && $onehot(
      wait_go
  ))
  else $error("waiting request entered beside another client op");

  for (genvar slot = 0; slot < WaitSlots; slot++) begin : g_wait_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_valid[slot] |-> wait_req[slot].op == McRead || wait_req[slot].op == McWrite)
    else $error("write-back request in a waiting slot");
    assert property (@(posedge clk) disable iff (!rst_n) wait_go[slot] |-> wait_valid[slot])
    else $error("empty waiting slot issued");
    // A request never passes a waiting request of its line
    for (genvar client = 0; client < McNumClients; client++) begin : g_pass
      assert property (@(posedge clk) disable iff (!rst_n)
          take[client] && wait_valid[slot] && req[client].op != McWriteBackAll |->
          req[client].addr[DramAddrW-1:OffsetW] != wait_req[slot].addr[DramAddrW-1:OffsetW])
      else $error("request passed a waiting request of its line");
    end
  end

  for (genvar client = 0; client < McNumClients; client++) begin : g_take_checks
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[client] && wait_take[client] |->
        !(take[1-client] && req[1-client].addr[DramAddrW-1:OffsetW] ==
          req[client].addr[DramAddrW-1:OffsetW]))
    else $error("request of one line taken into S0 and a waiting slot together");
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        wait_fill[client*WaitDepth+:WaitDepth]
    ))
    else $error("two waiting slots filled from one port");
  end

  // Waiting requests may enter in any order only because their lines differ
  for (genvar slot = 0; slot < WaitSlots; slot++) begin : g_wait_lines
    for (genvar other = slot + 1; other < WaitSlots; other++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n) wait_valid[slot] && wait_valid[other] |->
          wait_req[slot].addr[DramAddrW-1:OffsetW] != wait_req[other].addr[DramAddrW-1:OffsetW])
      else $error("two waiting requests of one line");
    end
  end
`endif

endmodule
