// Back-end scheduler with free traffic and fixed weights and credits for the prover
module cbg_formal_backend_dispatch
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 4,
    parameter int unsigned NumDomains = 16,
    parameter int unsigned Contexts = 4,
    parameter int BoundAdjust = 0,
    localparam int unsigned ContextW = $clog2(Contexts),
    localparam int unsigned NsIndexW = $clog2(NumNs)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                push_valid,
    input logic [NsIndexW-1:0] push_ns,
    input logic [ContextW-1:0] push_context,
    input logic                take,
    input logic                release_valid,
    input logic [ContextW-1:0] release_context
);

  // Domain 0 (namespaces 0 and 1) has two credits, domain 1 (namespaces 2
  // and 3) no limit, and the other domains have no namespace. The scheduler
  // wraps its round robin at the width of dom_t, so all 16 domains are kept.
  localparam logic [7:0] DomWeight[2] = '{8'd2, 8'd1};
  localparam logic [7:0] DomCredits[2] = '{8'd2, 8'd0};
  localparam logic [7:0] NsWeight[4] = '{8'd2, 8'd0, 8'd1, 8'd3};
  localparam int unsigned NsDomain[4] = '{0, 0, 1, 1};

  ns_cfg_t                 ns_cfg        [     NumNs];
  dom_cfg_t                dom_cfg       [NumDomains];
  dom_t                    context_domain[  Contexts];
  dom_t                    push_domain;
  logic                    queue_valid;
  logic     [ContextW-1:0] queue_context;
  logic                    queue_take;

  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      ns_cfg[ns] = '0;
      ns_cfg[ns].domain = dom_t'(NsDomain[ns]);
      ns_cfg[ns].backend_weight = NsWeight[ns];
    end
    for (int domain = 0; domain < int'(NumDomains); domain++) begin
      dom_cfg[domain] = '0;
      if (domain < 2) begin
        dom_cfg[domain].backend_weight  = DomWeight[domain];
        dom_cfg[domain].backend_credits = DomCredits[domain];
      end
    end
  end

  assign push_domain = ns_cfg[push_ns].domain;
  assign queue_take  = take && queue_valid;

  always_ff @(posedge clk) begin
    if (push_valid) context_domain[push_context] <= push_domain;
  end

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_backend_dispatch #(
      .NumNs     (NumNs),
      .NumDomains(NumDomains),
      .Contexts  (Contexts)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (ns_cfg),
      .dom_cfg       (dom_cfg),
      .push_valid    (push_valid),
      .push_ns       (push_ns),
      .push_domain   (push_domain),
      .push_context  (push_context),
      .queue_valid   (queue_valid),
      .queue_context (queue_context),
      .queue_take    (queue_take),
      .take_domain   (context_domain[queue_context]),
      .release_valid (release_valid),
      .release_domain(context_domain[release_context])
  );

  cbg_backend_dispatch_check #(
      .NumNs      (NumNs),
      .NumDomains (NumDomains),
      .Contexts   (Contexts),
      .BoundAdjust(BoundAdjust)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .ns_cfg         (ns_cfg),
      .dom_cfg        (dom_cfg),
      .push_valid     (push_valid),
      .push_ns        (push_ns),
      .push_domain    (push_domain),
      .push_context   (push_context),
      .queue_valid    (queue_valid),
      .queue_context  (queue_context),
      .queue_take     (queue_take),
      .take_domain    (context_domain[queue_context]),
      .release_valid  (release_valid),
      .release_context(release_context),
      .release_domain (context_domain[release_context])
  );

  // Helper invariants for the induction. The queues hold exactly the queued
  // contexts of their namespace in a chain from head to tail, the credit
  // counts match, and a waiting domain or namespace has seen no more picks
  // than the turns from it to the current one allow.
  localparam int unsigned ContextCountW = $clog2(Contexts + 1);

  // Quanta of the used domains after one domain up to another, both
  // counted round the ring, and likewise of the namespaces of one domain
  function automatic int unsigned domain_span(input int unsigned from, input int unsigned to);
    int unsigned total;
    total = 0;
    for (int unsigned step = 1; step <= NumDomains; step++) begin
      int unsigned index;
      index = (from + step) % NumDomains;
      if (index < 2) total += (DomWeight[index] == '0) ? 1 : int'(DomWeight[index]);
      if (index == to) break;
    end
    return total;
  endfunction

  function automatic int unsigned ns_span(input int unsigned from, input int unsigned to,
                                          input int unsigned domain);
    int unsigned total;
    total = 0;
    for (int unsigned step = 1; step <= NumNs; step++) begin
      int unsigned index;
      index = (from + step) % NumNs;
      if (NsDomain[index] == domain) total += (NsWeight[index] == '0) ? 1 : int'(NsWeight[index]);
      if (index == to) break;
    end
    return total;
  endfunction

  logic lists_ok;
  logic credits_ok;
  logic turns_ok;

  always_comb begin
    lists_ok = (u_check.queued & ~u_check.busy) == '0;
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      logic [ContextW-1:0] chain[Contexts];
      logic [ContextCountW-1:0] members;
      members = '0;
      for (int index = 0; index < int'(Contexts); index++) begin
        if (u_check.queued[index] && 32'(u_check.context_ns[index]) == ns) members += 1'b1;
      end
      if (u_dut.ns_count[ns] != members) lists_ok = 1'b0;
      if (u_dut.ns_count[ns] != '0 && 32'(u_dut.ns_domain[ns]) != NsDomain[ns]) lists_ok = 1'b0;
      chain[0] = u_dut.ns_head[ns];
      for (int link = 1; link < int'(Contexts); link++)
      chain[link] = u_dut.context_next[chain[link-1]];
      for (int link = 0; link < int'(Contexts); link++) begin
        if (32'(link) < 32'(u_dut.ns_count[ns])) begin
          if (!u_check.queued[chain[link]] || 32'(u_check.context_ns[chain[link]]) != ns)
            lists_ok = 1'b0;
          if (32'(link) + 1 == 32'(u_dut.ns_count[ns]) && chain[link] != u_dut.ns_tail[ns])
            lists_ok = 1'b0;
          for (int later = link + 1; later < int'(Contexts); later++) begin
            if (32'(later) < 32'(u_dut.ns_count[ns]) && chain[later] == chain[link])
              lists_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    credits_ok = 1'b1;
    for (int domain = 0; domain < int'(NumDomains); domain++) begin
      logic [ContextCountW-1:0] issued;
      issued = '0;
      for (int index = 0; index < int'(Contexts); index++) begin
        if (u_check.busy[index] && !u_check.queued[index] &&
            32'(ns_cfg[u_check.context_ns[index]].domain) == domain) begin
          issued += 1'b1;
        end
      end
      if (u_dut.outstanding[domain] != u_check.outstanding[domain] ||
          u_check.outstanding[domain] != issued) begin
        credits_ok = 1'b0;
      end
    end
    for (int index = 0; index < int'(Contexts); index++) begin
      if (u_check.busy[index] && context_domain[index] != ns_cfg[u_check.context_ns[index]].domain) begin
        credits_ok = 1'b0;
      end
    end
  end

  // The loops run over constant turn holders, so that every span is a constant
  always_comb begin
    turns_ok = 32'(u_dut.current_domain) < 2;
    for (int current = 0; current < 2; current++) begin
      if (32'(u_dut.current_domain) == current) begin
        if (32'(u_dut.domain_left) + 1 > domain_span(current + NumDomains - 1, current)) begin
          turns_ok = 1'b0;
        end
        for (int domain = 0; domain < 2; domain++) begin
          if (u_check.dom_waiting[domain] && current == domain && u_check.dom_wait[domain] != '0) begin
            turns_ok = 1'b0;
          end
          if (u_check.dom_waiting[domain] && current != domain &&
              32'(u_check.dom_wait[domain]) + 32'(u_dut.domain_left) > domain_span(
                  domain, current
              )) begin
            turns_ok = 1'b0;
          end
        end
      end
    end

    for (int domain = 0; domain < 2; domain++) begin
      for (int turn = 0; turn < int'(NumNs); turn++) begin
        if (32'(u_dut.current_ns[domain]) == turn) begin
          if (NsDomain[turn] != domain && u_dut.ns_left[domain] != '0) turns_ok = 1'b0;
          if (NsDomain[turn] == domain && 32'(u_dut.ns_left[domain]) + 1 > ns_span(
                  turn + NumNs - 1, turn, domain
              )) begin
            turns_ok = 1'b0;
          end
          for (int ns = 0; ns < int'(NumNs); ns++) begin
            if (NsDomain[ns] == domain && u_check.ns_waiting[ns]) begin
              if (turn == ns || NsDomain[turn] != domain) begin
                if (u_check.ns_wait[ns] != '0) turns_ok = 1'b0;
              end else if (32'(u_check.ns_wait[ns]) + 32'(u_dut.ns_left[domain]) > ns_span(
                      ns, turn, domain
                  )) begin
                turns_ok = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  assert property (@(posedge clk) !rst_n || lists_ok);
  assert property (@(posedge clk) !rst_n || credits_ok);
  assert property (@(posedge clk) !rst_n || turns_ok);

endmodule
