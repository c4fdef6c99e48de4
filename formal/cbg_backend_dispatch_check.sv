// Pick rules of the back-end scheduler: picks take a queued command of a
// domain with credit left, and waiting domains and namespaces are served
// within their deficit round-robin bounds
module cbg_backend_dispatch_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 3,
    parameter int unsigned NumDomains = 2,
    parameter int unsigned Contexts = 4,
    parameter int BoundAdjust = 0,
    parameter int unsigned WaitW = 4,
    localparam int unsigned ContextW = $clog2(Contexts),
    localparam int unsigned NsIndexW = $clog2(NumNs)
) (
    input logic                    clk,
    input logic                    rst_n,
    input ns_cfg_t                 ns_cfg         [     NumNs],
    input dom_cfg_t                dom_cfg        [NumDomains],
    input logic                    push_valid,
    input logic     [NsIndexW-1:0] push_ns,
    input dom_t                    push_domain,
    input logic     [ContextW-1:0] push_context,
    input logic                    queue_valid,
    input logic     [ContextW-1:0] queue_context,
    input logic                    queue_take,
    input dom_t                    take_domain,
    input logic                    release_valid,
    input logic     [ContextW-1:0] release_context,
    input dom_t                    release_domain
);

  localparam int unsigned ContextCountW = $clog2(Contexts + 1);

  typedef logic [WaitW-1:0] wait_t;

  function automatic wait_t quantum(input logic [7:0] weight);
    return (weight == '0) ? wait_t'(1) : wait_t'(weight);
  endfunction

  logic  [     Contexts-1:0] busy;
  logic  [     Contexts-1:0] queued;
  logic  [     NsIndexW-1:0] context_ns   [  Contexts];
  logic  [ContextCountW-1:0] outstanding  [NumDomains];
  logic  [   NumDomains-1:0] credit_ok;
  logic  [        NumNs-1:0] ns_waiting;
  logic  [   NumDomains-1:0] dom_waiting;
  dom_t                      taken_domain;
  logic  [     NsIndexW-1:0] taken_ns;
  wait_t                     ns_bound     [     NumNs];
  wait_t                     dom_bound    [NumDomains];
  wait_t                     ns_wait      [     NumNs];
  wait_t                     dom_wait     [NumDomains];

  // Contexts from push to release, and queued until picked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy   <= '0;
      queued <= '0;
      for (int domain = 0; domain < int'(NumDomains); domain++) outstanding[domain] <= '0;
    end else begin
      for (int index = 0; index < int'(Contexts); index++) begin
        if (push_valid && 32'(push_context) == index) begin
          busy[index]   <= 1'b1;
          queued[index] <= 1'b1;
        end else begin
          if (queue_take && 32'(queue_context) == index) queued[index] <= 1'b0;
          if (release_valid && 32'(release_context) == index) busy[index] <= 1'b0;
        end
      end
      for (int domain = 0; domain < int'(NumDomains); domain++) begin
        outstanding[domain] <= outstanding[domain] +
            ContextCountW'(queue_take && 32'(taken_domain) == domain) -
            ContextCountW'(release_valid && 32'(release_domain) == domain);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) context_ns[push_context] <= push_ns;
  end

  assign taken_ns = context_ns[queue_context];
  assign taken_domain = ns_cfg[taken_ns].domain;

  always_comb begin
    ns_waiting  = '0;
    dom_waiting = '0;
    for (int domain = 0; domain < int'(NumDomains); domain++) begin
      credit_ok[domain] = dom_cfg[domain].backend_credits == '0 ||
          32'(outstanding[domain]) < 32'(dom_cfg[domain].backend_credits);
    end
    for (int index = 0; index < int'(Contexts); index++) begin
      for (int ns = 0; ns < int'(NumNs); ns++) begin
        if (queued[index] && 32'(context_ns[index]) == ns) begin
          for (int domain = 0; domain < int'(NumDomains); domain++) begin
            if (32'(ns_cfg[ns].domain) == domain && credit_ok[domain]) begin
              ns_waiting[ns] = 1'b1;
              dom_waiting[domain] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Bounds from the weights. A waiting domain sees at most one quantum of
  // every other domain that has a namespace, and a waiting namespace one
  // quantum of every other namespace of its domain, because a turn that is
  // left early is not resumed.
  always_comb begin
    for (int domain = 0; domain < int'(NumDomains); domain++) begin
      dom_bound[domain] = wait_t'(BoundAdjust);
      for (int other = 0; other < int'(NumDomains); other++) begin
        logic used;
        used = 1'b0;
        for (int ns = 0; ns < int'(NumNs); ns++) begin
          if (32'(ns_cfg[ns].domain) == other) used = 1'b1;
        end
        if (other != domain && used) dom_bound[domain] += quantum(dom_cfg[other].backend_weight);
      end
    end
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      ns_bound[ns] = wait_t'(BoundAdjust);
      for (int other = 0; other < int'(NumNs); other++) begin
        if (other != ns && ns_cfg[other].domain == ns_cfg[ns].domain) begin
          ns_bound[ns] += quantum(ns_cfg[other].backend_weight);
        end
      end
    end
  end

  // Picks of others while one waits, against the bounds
  cbg_wait_count_check #(
      .NumNs     (NumNs),
      .NumDomains(NumDomains),
      .WaitW     (WaitW),
      .Served    ("picks")
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .ns_cfg     (ns_cfg),
      .take       (queue_take),
      .take_domain(taken_domain),
      .take_ns    (ns_t'(taken_ns)),
      .ns_waiting (ns_waiting),
      .dom_waiting(dom_waiting),
      .ns_bound   (ns_bound),
      .dom_bound  (dom_bound),
      .ns_wait    (ns_wait),
      .dom_wait   (dom_wait)
  );

  // Contract of the back end: a free context per push, the namespace's own
  // domain, the picked command's domain, releases of picked commands only,
  // picks only while offered, and weights and credits held
  logic     port_ok;
  logic     config_held;
  ns_cfg_t  ns_cfg_q    [     NumNs];
  dom_cfg_t dom_cfg_q   [NumDomains];

  assign port_ok = (!push_valid || (32'(push_ns) < NumNs && 32'(push_context) < Contexts &&
                                    !busy[push_context] && push_domain == ns_cfg[push_ns].domain)) &&
      (!queue_take || (queue_valid && take_domain == taken_domain)) &&
      (!release_valid || (32'(release_context) < Contexts && busy[release_context] &&
                          !queued[release_context] &&
                          release_domain == ns_cfg[context_ns[release_context]].domain));

  always_ff @(posedge clk) begin
    ns_cfg_q  <= ns_cfg;
    dom_cfg_q <= dom_cfg;
  end

  always_comb begin
    config_held = 1'b1;
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      if (ns_cfg[ns] != ns_cfg_q[ns] || 32'(ns_cfg[ns].domain) >= NumDomains) config_held = 1'b0;
    end
    for (int domain = 0; domain < int'(NumDomains); domain++) begin
      if (dom_cfg[domain] != dom_cfg_q[domain]) config_held = 1'b0;
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assume property (@(posedge clk) !rst_n || port_ok);
  assume property (@(posedge clk) !started || config_held);
`else
  assert property (@(posedge clk) disable iff (!rst_n) port_ok)
  else $error("back-end scheduler driven outside its contract");
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> config_held)
  else $error("back-end weights, credits or domains changed under traffic");
`endif

  // A pick is a queued command of a domain with credit left
  logic pick_ok;

  assign pick_ok = queued[queue_context] && credit_ok[taken_domain];

  assert property (@(posedge clk) !rst_n || !queue_take || pick_ok);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) queue_take |-> pick_ok)
  else $error("pick of context %0d, which is not queued or has no credit", queue_context);
`endif

endmodule
