// Wait counts of a two-level deficit round-robin scheduler and their bounds
module cbg_wait_count_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 4,
    parameter int unsigned NumDomains = 3,
    parameter int unsigned WaitW = 4,
    // Noun for what the scheduler hands out, in the messages
    parameter string Served = "picks"
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  ns_cfg_t                  ns_cfg     [     NumNs],
    input  logic                     take,
    input  dom_t                     take_domain,
    input  ns_t                      take_ns,
    input  logic    [     NumNs-1:0] ns_waiting,
    input  logic    [NumDomains-1:0] dom_waiting,
    input  logic    [     WaitW-1:0] ns_bound   [     NumNs],
    input  logic    [     WaitW-1:0] dom_bound  [NumDomains],
    output logic    [     WaitW-1:0] ns_wait    [     NumNs],
    output logic    [     WaitW-1:0] dom_wait   [NumDomains]
);

  // Takes of others while one waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int domain = 0; domain < int'(NumDomains); domain++) dom_wait[domain] <= '0;
      for (int ns = 0; ns < int'(NumNs); ns++) ns_wait[ns] <= '0;
    end else begin
      for (int domain = 0; domain < int'(NumDomains); domain++) begin
        if (!dom_waiting[domain] || (take && 32'(take_domain) == domain)) begin
          dom_wait[domain] <= '0;
        end else if (take && dom_wait[domain] != '1) begin
          dom_wait[domain] <= dom_wait[domain] + 1'b1;
        end
      end
      for (int ns = 0; ns < int'(NumNs); ns++) begin
        if (!ns_waiting[ns] || (take && 32'(take_ns) == ns)) begin
          ns_wait[ns] <= '0;
        end else if (take && take_domain == ns_cfg[ns].domain && ns_wait[ns] != '1) begin
          ns_wait[ns] <= ns_wait[ns] + 1'b1;
        end
      end
    end
  end

  // Bounded wait of domains and namespaces
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_dom_wait
    assert property (@(posedge clk) !rst_n || dom_wait[domain] <= dom_bound[domain]);
  end
  for (genvar ns = 0; ns < NumNs; ns++) begin : g_ns_wait
    assert property (@(posedge clk) !rst_n || ns_wait[ns] <= ns_bound[ns]);
  end

`ifndef FORMAL
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_dom_wait_sva
    assert property (@(posedge clk) disable iff (!rst_n)
                     dom_waiting[domain] |-> dom_wait[domain] <= dom_bound[domain])
    else
      $error("domain %0d waited past %0d %s of other domains", domain, dom_bound[domain], Served);
  end
  for (genvar ns = 0; ns < NumNs; ns++) begin : g_ns_wait_sva
    assert property (@(posedge clk) disable iff (!rst_n) ns_waiting[ns] |-> ns_wait[ns] <= ns_bound[ns])
    else $error("namespace %0d waited past %0d %s of its domain", ns, ns_bound[ns], Served);
  end
`endif

endmodule
