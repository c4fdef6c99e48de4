// Request queues and deficit round-robin dispatch for the SHA farm. Waiting
// requests form one linked list per namespace in two RAMs indexed by task
// tag, so every tag can wait at once and no namespace blocks another at the
// input. The scheduler picks a domain by deficit round robin and then one of
// that domain's namespaces the same way, one chunk per weight unit at both
// levels, and hands out one job every few cycles.
module cbg_sha_dispatch #(
    parameter cbg_pkg::cbg_cfg_t Cfg = cbg_pkg::CbgCfgFull,
    parameter type sha_req_t = cbg_pkg::sha_req_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     req_valid,
    output logic     req_ready,
    input  sha_req_t req,

    output logic     job_valid,
    input  logic     job_ready,
    output sha_req_t job,

    input cbg_pkg::ns_cfg_t ns_cfg[Cfg.NumNs],
    input cbg_pkg::dom_cfg_t dom_cfg[Cfg.NumDomains],

    output logic pending
);

  localparam int unsigned NumNs = Cfg.NumNs;
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned TagIndexW = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned NsIndexW = (NumNs > 1) ? $clog2(NumNs) : 1;
  localparam int unsigned DomIndexW = (NumDomains > 1) ? $clog2(NumDomains) : 1;
  localparam int unsigned WeightW = $bits(ns_cfg[0].sha_weight);
  localparam int unsigned BufIdW = $bits(req.buf_id);

  typedef logic [TagIndexW-1:0] tag_index_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [NsIndexW-1:0] ns_index_t;
  typedef logic [DomIndexW-1:0] dom_index_t;
  typedef logic [WeightW-1:0] weight_t;

  // Per-namespace lists
  tag_index_t                  head_q           [     NumNs];
  tag_index_t                  tail_q           [     NumNs];
  count_t                      count_q          [     NumNs];
  dom_index_t                  ns_domain_q      [     NumNs];
  logic       [     NumNs-1:0] ns_waiting_q;

  // Scheduler
  dom_index_t                  dom_ptr_q;
  weight_t                     dom_left_q;
  ns_index_t                   ns_ptr_q         [NumDomains];
  weight_t                     ns_left_q        [NumDomains];

  // Pop pipeline: decide, read, deliver
  logic                        read_valid_q;
  logic                        deliver_valid_q;
  ns_index_t                   read_ns_q;
  ns_index_t                   deliver_ns_q;
  dom_index_t                  read_domain_q;
  dom_index_t                  deliver_domain_q;
  tag_index_t                  read_tag_q;
  tag_index_t                  deliver_tag_q;
  logic                        read_follow_q;
  logic                        deliver_follow_q;

  logic                        ready_q;
  logic                        job_valid_q;
  sha_req_t                    job_q;

  logic                        push;
  ns_index_t                   push_ns;
  tag_index_t                  push_tag;
  logic                        push_empty;
  logic                        decide;
  logic       [NumDomains-1:0] dom_waiting;
  logic       [     NumNs-1:0] ns_in_domain;
  logic                        keep_domain;
  dom_index_t                  sel_domain;
  weight_t                     sel_dom_left;
  logic                        keep_ns;
  ns_index_t                   sel_ns;
  weight_t                     sel_ns_left;
  tag_index_t                  next_tag;
  logic       [    BufIdW-1:0] buf_data;

  // Weight 0 counts as 1
  function automatic weight_t quantum(input weight_t weight);
    return (weight == '0) ? weight_t'(1) : weight;
  endfunction

  // First set bit after the pointer, wrapping round to the pointer itself
  function automatic dom_index_t next_domain(input logic [NumDomains-1:0] mask,
                                             input dom_index_t pointer);
    dom_index_t result;
    logic found;
    result = pointer;
    found  = 1'b0;
    for (int step = 1; step <= int'(NumDomains); step++) begin
      dom_index_t index;
      index = dom_index_t'((int'(pointer) + step) % int'(NumDomains));
      if (!found && mask[index]) begin
        result = index;
        found  = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic ns_index_t next_ns(input logic [NumNs-1:0] mask, input ns_index_t pointer);
    ns_index_t result;
    logic found;
    result = pointer;
    found  = 1'b0;
    for (int step = 1; step <= int'(NumNs); step++) begin
      ns_index_t index;
      index = ns_index_t'((int'(pointer) + step) % int'(NumNs));
      if (!found && mask[index]) begin
        result = index;
        found  = 1'b1;
      end
    end
    return result;
  endfunction

  // Input
  assign req_ready = ready_q;
  assign push = req_valid && ready_q;
  assign push_ns = ns_index_t'(req.ns);
  assign push_tag = tag_index_t'(req.tag);
  assign push_empty = count_q[push_ns] == '0;

  // Domain choice
  always_comb begin
    for (int d = 0; d < int'(NumDomains); d++) begin
      dom_waiting[d] = 1'b0;
      for (int n = 0; n < int'(NumNs); n++) begin
        if (ns_waiting_q[n] && ns_domain_q[n] == dom_index_t'(d)) dom_waiting[d] = 1'b1;
      end
    end
  end

  assign keep_domain = dom_waiting[dom_ptr_q] && (dom_left_q != '0);
  assign sel_domain = keep_domain ? dom_ptr_q : next_domain(dom_waiting, dom_ptr_q);
  assign sel_dom_left = (keep_domain ? dom_left_q : quantum(dom_cfg[sel_domain].sha_weight)) - 1'b1;

  // Namespace choice within the domain
  always_comb begin
    for (int n = 0; n < int'(NumNs); n++) begin
      ns_in_domain[n] = ns_waiting_q[n] && (ns_domain_q[n] == sel_domain);
    end
  end

  assign keep_ns = ns_in_domain[ns_ptr_q[sel_domain]] && (ns_left_q[sel_domain] != '0);
  assign sel_ns = keep_ns ? ns_ptr_q[sel_domain] : next_ns(ns_in_domain, ns_ptr_q[sel_domain]);
  assign sel_ns_left = (keep_ns ? ns_left_q[sel_domain] : quantum(
      ns_cfg[sel_ns].sha_weight
  )) - 1'b1;

  // One pop in flight, so a list head is never read before its update lands
  assign decide = (ns_waiting_q != '0) && !read_valid_q && !deliver_valid_q && !job_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_ptr_q  <= '0;
      dom_left_q <= '0;
      for (int d = 0; d < int'(NumDomains); d++) begin
        ns_ptr_q[d]  <= '0;
        ns_left_q[d] <= '0;
      end
    end else if (decide) begin
      dom_ptr_q             <= sel_domain;
      dom_left_q            <= sel_dom_left;
      ns_ptr_q[sel_domain]  <= sel_ns;
      ns_left_q[sel_domain] <= sel_ns_left;
    end
  end

  // List bookkeeping. A push that lands on the list being popped in the
  // decide cycle links behind the popped entry, so the read in the next
  // cycle returns it as the new head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      ns_waiting_q <= '0;
      for (int n = 0; n < int'(NumNs); n++) begin
        head_q[n]      <= '0;
        tail_q[n]      <= '0;
        count_q[n]     <= '0;
        ns_domain_q[n] <= '0;
      end
    end else begin
      ready_q <= 1'b1;
      for (int n = 0; n < int'(NumNs); n++) begin
        logic   push_here;
        logic   pop_here;
        count_t count_next;
        push_here  = push && (push_ns == ns_index_t'(n));
        pop_here   = decide && (sel_ns == ns_index_t'(n));
        count_next = count_q[n] + count_t'(push_here) - count_t'(pop_here);
        count_q[n]      <= count_next;
        ns_waiting_q[n] <= count_next != '0;
        if (push_here) begin
          tail_q[n]      <= push_tag;
          ns_domain_q[n] <= dom_index_t'(req.domain);
        end
        if (push_here && push_empty) head_q[n] <= push_tag;
        else if (deliver_valid_q && deliver_follow_q && (deliver_ns_q == ns_index_t'(n)))
          head_q[n] <= next_tag;
      end
    end
  end

  // Link and buffer RAMs
  cbg_ram_1r1w #(
      .Depth    (NumTags),
      .Width    (TagIndexW),
      .OutputReg(1'b0)
  ) u_next_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push && !push_empty),
      .wr_addr(tail_q[push_ns]),
      .wr_data(push_tag),
      .rd_en  (read_valid_q),
      .rd_addr(read_tag_q),
      .rd_data(next_tag)
  );

  cbg_ram_1r1w #(
      .Depth    (NumTags),
      .Width    (BufIdW),
      .OutputReg(1'b0)
  ) u_buf_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(push_tag),
      .wr_data(req.buf_id),
      .rd_en  (read_valid_q),
      .rd_addr(read_tag_q),
      .rd_data(buf_data)
  );

  // Pop pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q    <= 1'b0;
      deliver_valid_q <= 1'b0;
      job_valid_q     <= 1'b0;
    end else begin
      read_valid_q    <= decide;
      deliver_valid_q <= read_valid_q;
      if (deliver_valid_q) job_valid_q <= 1'b1;
      else if (job_ready) job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      read_ns_q     <= sel_ns;
      read_domain_q <= sel_domain;
      read_tag_q    <= head_q[sel_ns];
      read_follow_q <= (count_q[sel_ns] != count_t'(1)) || (push && push_ns == sel_ns);
    end
    if (read_valid_q) begin
      deliver_ns_q     <= read_ns_q;
      deliver_domain_q <= read_domain_q;
      deliver_tag_q    <= read_tag_q;
      deliver_follow_q <= read_follow_q;
    end
    if (deliver_valid_q) begin
      job_q        <= '0;
      job_q.tag    <= $bits(job_q.tag)'(deliver_tag_q);
      job_q.buf_id <= buf_data;
      job_q.ns     <= $bits(job_q.ns)'(deliver_ns_q);
      job_q.domain <= $bits(job_q.domain)'(deliver_domain_q);
    end
  end

  assign job_valid = job_valid_q;
  assign job = job_q;
  assign pending = (ns_waiting_q != '0) || read_valid_q || deliver_valid_q || job_valid_q;

`ifndef SYNTHESIS
  // Request fields in range
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(req.tag) < NumTags)
  else $error("tag out of range");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(req.ns) < NumNs)
  else $error("namespace out of range");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(req.domain) < NumDomains)
  else $error("domain out of range");

  // A namespace's requests share its domain
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !push_empty |-> ns_domain_q[push_ns] == dom_index_t'(req.domain))
  else $error("namespace changed domain while requests were waiting");

  // Scheduler picks a waiting namespace
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> ns_waiting_q[sel_ns])
  else $error("dispatch from an empty namespace");
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> ns_domain_q[sel_ns] == sel_domain)
  else $error("namespace outside the chosen domain");

  // A head write from the pop never meets a push into an empty list
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_valid_q && deliver_follow_q && push && push_ns == deliver_ns_q |-> !push_empty)
  else $error("list head written twice");

  // Job handshake
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("job changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) deliver_valid_q |-> !job_valid_q)
  else $error("job register overwritten");
`endif

endmodule
