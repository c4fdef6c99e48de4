// Back-end command scheduler. Queued flash commands wait in one linked list of
// contexts per namespace. A deficit round robin with a cost of one per command
// picks a domain among those with a queued command and credit left, serving
// it its weight in commands in a row, and then a namespace of that domain the
// same way. A domain's credit is held from a command's pick to its release.
module cbg_backend_dispatch
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 32,
    parameter int unsigned NumDomains = 16,
    parameter int unsigned Contexts = 256,
    localparam int unsigned ContextW = $clog2(Contexts),
    localparam int unsigned NsIndexW = $clog2(NumNs)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  ns_cfg_t                 ns_cfg        [     NumNs],
    input  dom_cfg_t                dom_cfg       [NumDomains],
    input  logic                    push_valid,
    input  logic     [NsIndexW-1:0] push_ns,
    input  dom_t                    push_domain,
    input  logic     [ContextW-1:0] push_context,
    output logic                    queue_valid,
    output logic     [ContextW-1:0] queue_context,
    input  logic                    queue_take,
    input  dom_t                    take_domain,
    input  logic                    release_valid,
    input  dom_t                    release_domain
);

  localparam int unsigned QueueCountW = $clog2(Contexts + 1);

  typedef logic [ContextW-1:0] context_t;

  context_t                   context_next   [  Contexts];
  context_t                   ns_head        [     NumNs];
  context_t                   ns_tail        [     NumNs];
  logic     [QueueCountW-1:0] ns_count       [     NumNs];
  dom_t                       ns_domain      [     NumNs];
  logic     [QueueCountW-1:0] outstanding    [NumDomains];

  logic     [ NumDomains-1:0] domain_ready;
  logic     [      NumNs-1:0] ns_ready;
  dom_t                       current_domain;
  logic     [            7:0] domain_left;
  logic     [   NsIndexW-1:0] current_ns     [NumDomains];
  logic     [            7:0] ns_left        [NumDomains];
  logic                       domain_stay;
  logic                       ns_stay;
  dom_t                       chosen_domain;
  logic     [   NsIndexW-1:0] chosen_ns;

  // First set bit after start, wrapping round to start itself last
  function automatic logic [NsIndexW-1:0] next_after_ns(input logic [NumNs-1:0] ready,
                                                        input logic [NsIndexW-1:0] start);
    logic [ 2*NumNs-1:0] doubled;
    logic [NsIndexW-1:0] result;
    doubled = {ready, ready} >> (start + 1'b1);
    result  = start;
    for (int index = NumNs - 1; index >= 0; index--) begin
      if (doubled[index]) result = NsIndexW'(index) + start + 1'b1;
    end
    return result;
  endfunction

  function automatic dom_t next_after_domain(input logic [NumDomains-1:0] ready, input dom_t start);
    logic [2*NumDomains-1:0] doubled;
    dom_t result;
    doubled = {ready, ready} >> (start + 1'b1);
    result  = start;
    for (int index = NumDomains - 1; index >= 0; index--) begin
      if (doubled[index]) result = dom_t'(index) + start + 1'b1;
    end
    return result;
  endfunction

  // Domain, then namespace
  always_comb begin
    domain_ready = '0;
    for (int domain = 0; domain < NumDomains; domain++) begin
      logic credit_ok;
      credit_ok = dom_cfg[domain].backend_credits == '0 ||
          32'(outstanding[domain]) < 32'(dom_cfg[domain].backend_credits);
      for (int ns = 0; ns < NumNs; ns++) begin
        if (ns_count[ns] != '0 && ns_domain[ns] == dom_t'(domain) && credit_ok) begin
          domain_ready[domain] = 1'b1;
        end
      end
    end
    domain_stay   = domain_ready[current_domain] && domain_left != '0;
    chosen_domain = domain_stay ? current_domain : next_after_domain(domain_ready, current_domain);
    for (int ns = 0; ns < NumNs; ns++) begin
      ns_ready[ns] = ns_count[ns] != '0 && ns_domain[ns] == chosen_domain;
    end
    ns_stay = ns_ready[current_ns[chosen_domain]] && ns_left[chosen_domain] != '0;
    chosen_ns = ns_stay ? current_ns[chosen_domain] :
        next_after_ns(ns_ready, current_ns[chosen_domain]);
    queue_valid = domain_ready != '0;
    queue_context = ns_head[chosen_ns];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < Contexts; index++) context_next[index] <= '0;
      for (int ns = 0; ns < NumNs; ns++) begin
        ns_head[ns]   <= '0;
        ns_tail[ns]   <= '0;
        ns_count[ns]  <= '0;
        ns_domain[ns] <= '0;
      end
      for (int domain = 0; domain < NumDomains; domain++) begin
        outstanding[domain] <= '0;
        current_ns[domain]  <= '0;
        ns_left[domain]     <= '0;
      end
      current_domain <= '0;
      domain_left    <= '0;
    end else begin
      // Queue push and pop, which may meet on one namespace
      for (int ns = 0; ns < NumNs; ns++) begin
        logic push_here;
        logic pop_here;
        push_here = push_valid && push_ns == NsIndexW'(ns);
        pop_here  = queue_take && chosen_ns == NsIndexW'(ns);
        if (push_here) begin
          ns_tail[ns]   <= push_context;
          ns_domain[ns] <= push_domain;
          if (ns_count[ns] != '0) context_next[ns_tail[ns]] <= push_context;
        end
        if (pop_here) begin
          ns_head[ns] <= (ns_count[ns] == QueueCountW'(1)) ? push_context : context_next[ns_head[ns]];
        end else if (push_here && ns_count[ns] == '0) begin
          ns_head[ns] <= push_context;
        end
        ns_count[ns] <= ns_count[ns] + QueueCountW'(push_here) - QueueCountW'(pop_here);
      end

      // Round-robin state
      if (queue_take) begin
        if (domain_stay) begin
          domain_left <= domain_left - 1'b1;
        end else begin
          current_domain <= chosen_domain;
          domain_left <= (dom_cfg[chosen_domain].backend_weight == '0) ? 8'd0 :
              dom_cfg[chosen_domain].backend_weight - 1'b1;
        end
        if (ns_stay) begin
          ns_left[chosen_domain] <= ns_left[chosen_domain] - 1'b1;
        end else begin
          current_ns[chosen_domain] <= chosen_ns;
          ns_left[chosen_domain] <= (ns_cfg[chosen_ns].backend_weight == '0) ? 8'd0 :
              ns_cfg[chosen_ns].backend_weight - 1'b1;
        end
      end

      // Credits
      for (int domain = 0; domain < NumDomains; domain++) begin
        outstanding[domain] <= outstanding[domain] +
            QueueCountW'(queue_take && take_domain == dom_t'(domain)) -
            QueueCountW'(release_valid && release_domain == dom_t'(domain));
      end
    end
  end

`ifndef SYNTHESIS
  // Picks only from a ready queue
  assert property (@(posedge clk) disable iff (!rst_n) queue_take |-> queue_valid)
  else $error("back-end queue taken while empty");

  // Credits
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_credit_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        dom_cfg[domain].backend_credits != '0 |-> 32'(outstanding[domain]) <= 32'(dom_cfg[domain].backend_credits))
    else $error("domain over its back-end credits");
  end
`endif

endmodule
