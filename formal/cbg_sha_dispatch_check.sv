// Job rules of the SHA dispatcher: jobs come from waiting requests, and a
// waiting domain or namespace is served within its deficit round-robin bound
module cbg_sha_dispatch_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 4,
    parameter int unsigned NumDomains = 3,
    parameter int unsigned NumTags = 4,
    parameter int BoundAdjust = 0,
    parameter int unsigned WaitW = 4
) (
    input logic     clk,
    input logic     rst_n,
    input logic     req_valid,
    input logic     req_ready,
    input sha_req_t req,
    input logic     job_valid,
    input logic     job_ready,
    input sha_req_t job,
    input ns_cfg_t  ns_cfg   [     NumNs],
    input dom_cfg_t dom_cfg  [NumDomains]
);

  typedef logic [WaitW-1:0] wait_t;

  function automatic wait_t quantum(input logic [7:0] weight);
    return (weight == '0) ? wait_t'(1) : wait_t'(weight);
  endfunction

  logic                     push;
  logic                     take;
  logic    [   NumTags-1:0] busy;
  ns_t                      tag_ns      [   NumTags];
  buf_id_t                  tag_buf     [   NumTags];
  logic    [     NumNs-1:0] ns_waiting;
  logic    [NumDomains-1:0] dom_waiting;
  wait_t                    ns_bound    [     NumNs];
  wait_t                    dom_bound   [NumDomains];
  wait_t                    ns_wait     [     NumNs];
  wait_t                    dom_wait    [NumDomains];

  assign push = req_valid && req_ready;
  assign take = job_valid && job_ready;

  // Requests waiting per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int tag = 0; tag < int'(NumTags); tag++) begin
        if (push && 32'(req.tag) == tag) busy[tag] <= 1'b1;
        else if (take && 32'(job.tag) == tag) busy[tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      tag_ns[req.tag[$clog2(NumTags)-1:0]]  <= req.ns;
      tag_buf[req.tag[$clog2(NumTags)-1:0]] <= req.buf_id;
    end
  end

  always_comb begin
    ns_waiting  = '0;
    dom_waiting = '0;
    for (int tag = 0; tag < int'(NumTags); tag++) begin
      if (busy[tag]) begin
        for (int ns = 0; ns < int'(NumNs); ns++) begin
          if (32'(tag_ns[tag]) == ns) begin
            ns_waiting[ns] = 1'b1;
            for (int dom = 0; dom < int'(NumDomains); dom++) begin
              if (32'(ns_cfg[ns].domain) == dom) dom_waiting[dom] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Bounds from the weights: one quantum of every other domain, and of every
  // other namespace of the same domain
  always_comb begin
    for (int dom = 0; dom < int'(NumDomains); dom++) begin
      dom_bound[dom] = wait_t'(BoundAdjust);
      for (int other = 0; other < int'(NumDomains); other++) begin
        if (other != dom) dom_bound[dom] = dom_bound[dom] + quantum(dom_cfg[other].sha_weight);
      end
    end
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      ns_bound[ns] = wait_t'(BoundAdjust);
      for (int other = 0; other < int'(NumNs); other++) begin
        if (other != ns && ns_cfg[other].domain == ns_cfg[ns].domain) begin
          ns_bound[ns] = ns_bound[ns] + quantum(ns_cfg[other].sha_weight);
        end
      end
    end
  end

  // Jobs to others while one waits, against the bounds
  cbg_wait_count_check #(
      .NumNs     (NumNs),
      .NumDomains(NumDomains),
      .WaitW     (WaitW),
      .Served    ("jobs")
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .ns_cfg     (ns_cfg),
      .take       (take),
      .take_domain(job.domain),
      .take_ns    (job.ns),
      .ns_waiting (ns_waiting),
      .dom_waiting(dom_waiting),
      .ns_bound   (ns_bound),
      .dom_bound  (dom_bound),
      .ns_wait    (ns_wait),
      .dom_wait   (dom_wait)
  );

  // Contract of the sequencer: known namespaces and tags, one request per
  // tag, the namespace's own domain, and weights and domains held
  logic     push_ok;
  logic     config_held;
  ns_cfg_t  ns_cfg_q    [     NumNs];
  dom_cfg_t dom_cfg_q   [NumDomains];

  assign push_ok = !push || (32'(req.ns) < NumNs && 32'(req.tag) < NumTags && !busy[req.tag[$clog2(
      NumTags
  )-1:0]] && req.domain == ns_cfg[req.ns[$clog2(
      NumNs
  )-1:0]].domain);

  always_ff @(posedge clk) begin
    ns_cfg_q  <= ns_cfg;
    dom_cfg_q <= dom_cfg;
  end

  always_comb begin
    config_held = 1'b1;
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      if (ns_cfg[ns] != ns_cfg_q[ns] || 32'(ns_cfg[ns].domain) >= NumDomains) config_held = 1'b0;
    end
    for (int dom = 0; dom < int'(NumDomains); dom++) begin
      if (dom_cfg[dom] != dom_cfg_q[dom]) config_held = 1'b0;
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assume property (@(posedge clk) !rst_n || push_ok);
  assume property (@(posedge clk) !started || config_held);
`else
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ok)
  else $error("SHA request with a busy tag, an unknown namespace or another domain");
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> config_held)
  else $error("SHA weights or namespace domains changed under traffic");
`endif

  // A job is a waiting request, whole
  logic job_ok;

  always_comb begin
    job_ok = 32'(job.tag) < NumTags && 32'(job.ns) < NumNs;
    for (int tag = 0; tag < int'(NumTags); tag++) begin
      if (32'(job.tag) == tag && !(busy[tag] && job.ns == tag_ns[tag] && job.buf_id == tag_buf[tag]))
        job_ok = 1'b0;
    end
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      if (32'(job.ns) == ns && job.domain != ns_cfg[ns].domain) job_ok = 1'b0;
    end
  end

  assert property (@(posedge clk) !rst_n || !take || job_ok);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) take |-> job_ok)
  else $error("SHA job tag %0d was not waiting or lost its fields", job.tag);
`endif

endmodule
