// Induction invariants of the SHA dispatcher against the state of its checker
module cbg_sha_dispatch_invariants
  import cbg_pkg::*;
#(
    parameter  int unsigned NumNs      = 4,
    parameter  int unsigned NumDomains = 3,
    parameter  int unsigned NumTags    = 3,
    parameter  int unsigned WaitW      = 4,
    localparam int unsigned TagIndexW  = (NumTags > 1) ? $clog2(NumTags) : 1,
    localparam int unsigned ListCountW = $clog2(NumTags + 1),
    localparam int unsigned NsIndexW   = (NumNs > 1) ? $clog2(NumNs) : 1,
    localparam int unsigned DomIndexW  = (NumDomains > 1) ? $clog2(NumDomains) : 1
) (
    input logic clk,
    input logic rst_n,

    input ns_cfg_t  ns_cfg [     NumNs],
    input dom_cfg_t dom_cfg[NumDomains],

    // Dispatcher
    input logic     [ DomIndexW-1:0] dom_ptr,
    input logic     [           7:0] dom_left,
    input logic     [  NsIndexW-1:0] ns_ptr        [NumDomains],
    input logic     [           7:0] ns_left       [NumDomains],
    input logic     [ListCountW-1:0] count         [     NumNs],
    input logic     [     NumNs-1:0] ns_waiting,
    input logic     [ DomIndexW-1:0] ns_domain     [     NumNs],
    input logic     [ TagIndexW-1:0] head          [     NumNs],
    input logic     [ TagIndexW-1:0] tail          [     NumNs],
    input logic                      read_valid,
    input logic                      deliver_valid,
    input logic                      job_valid,
    input logic     [  NsIndexW-1:0] read_ns,
    input logic     [  NsIndexW-1:0] deliver_ns,
    input logic     [ DomIndexW-1:0] read_domain,
    input logic     [ DomIndexW-1:0] deliver_domain,
    input logic     [ TagIndexW-1:0] read_tag,
    input logic     [ TagIndexW-1:0] deliver_tag,
    input logic                      read_follow,
    input logic                      deliver_follow,
    input sha_req_t                  job,
    input logic     [ TagIndexW-1:0] next_mem      [   NumTags],
    input logic     [ TagIndexW-1:0] next_read,
    input buf_id_t                   buf_mem       [   NumTags],
    input buf_id_t                   buf_read,

    // Checker
    input logic    [NumTags-1:0] busy,
    input ns_t                   tag_ns  [   NumTags],
    input buf_id_t               tag_buf [   NumTags],
    input logic    [  WaitW-1:0] dom_wait[NumDomains],
    input logic    [  WaitW-1:0] ns_wait [     NumNs]
);

  typedef logic [11:0] sum_t;

  function automatic sum_t quantum(input logic [7:0] weight);
    return (weight == '0) ? sum_t'(1) : sum_t'(weight);
  endfunction

  function automatic int unsigned ns_dom(input logic [NsIndexW-1:0] ns);
    return int'(ns_cfg[ns].domain);
  endfunction

  // Job in flight between the pick and its take
  logic                 flight;
  logic [ NsIndexW-1:0] flight_ns;
  logic [DomIndexW-1:0] flight_domain;
  logic [TagIndexW-1:0] flight_tag;

  assign flight = read_valid || deliver_valid || job_valid;

  always_comb begin
    flight_ns = job.ns[NsIndexW-1:0];
    flight_domain = job.domain[DomIndexW-1:0];
    flight_tag = job.tag[TagIndexW-1:0];
    if (read_valid) begin
      flight_ns = read_ns;
      flight_domain = read_domain;
      flight_tag = read_tag;
    end else if (deliver_valid) begin
      flight_ns = deliver_ns;
      flight_domain = deliver_domain;
      flight_tag = deliver_tag;
    end
  end

  // Pipeline and job register
  logic pipe_ok;

  always_comb begin
    pipe_ok = 32'(read_valid) + 32'(deliver_valid) + 32'(job_valid) <= 1;
    if (flight) begin
      if (32'(flight_ns) >= NumNs || 32'(flight_tag) >= NumTags) pipe_ok = 1'b0;
      else if (!busy[flight_tag] || 32'(tag_ns[flight_tag]) != 32'(flight_ns)) pipe_ok = 1'b0;
      else if (32'(flight_domain) != ns_dom(flight_ns)) pipe_ok = 1'b0;
      if (flight_domain != dom_ptr || flight_ns != ns_ptr[dom_ptr]) pipe_ok = 1'b0;
    end
    if (read_valid && read_follow != (count[read_ns] != '0)) pipe_ok = 1'b0;
    if (deliver_valid && deliver_follow && count[deliver_ns] == '0) pipe_ok = 1'b0;
    if (deliver_valid && buf_read != tag_buf[deliver_tag]) pipe_ok = 1'b0;
    if (job_valid && (32'(job.tag) >= NumTags || 32'(job.ns) >= NumNs ||
                      32'(job.domain) >= NumDomains || job.buf_id != tag_buf[flight_tag])) begin
      pipe_ok = 1'b0;
    end
  end

  // Lists. The head of a list whose first entry is being popped is the link
  // of that entry, read from the RAM or already returned by it.
  logic                 list_ok;
  logic [TagIndexW-1:0] list_head[NumNs];

  always_comb begin
    list_ok = 1'b1;
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      int waiting_tags;
      logic [TagIndexW-1:0] entry;
      logic [NumTags-1:0] seen;

      list_head[ns] = head[ns];
      if (read_valid && read_follow && 32'(read_ns) == ns) list_head[ns] = next_mem[read_tag];
      if (deliver_valid && deliver_follow && 32'(deliver_ns) == ns) list_head[ns] = next_read;

      waiting_tags = 0;
      for (int tag = 0; tag < int'(NumTags); tag++) begin
        if (busy[tag] && 32'(tag_ns[tag]) == ns) waiting_tags++;
      end
      if (32'(count[ns]) + 32'(flight && 32'(flight_ns) == ns) != waiting_tags) list_ok = 1'b0;
      if (ns_waiting[ns] != (count[ns] != '0)) list_ok = 1'b0;
      if (count[ns] != '0 && 32'(ns_domain[ns]) != ns_dom(NsIndexW'(ns))) list_ok = 1'b0;

      entry = list_head[ns];
      seen  = '0;
      for (int position = 0; position < int'(NumTags); position++) begin
        if (position < int'(count[ns])) begin
          if (32'(entry) >= NumTags || seen[entry] || !busy[entry] || 32'(tag_ns[entry]) != ns ||
              (flight && entry == flight_tag)) begin
            list_ok = 1'b0;
          end else begin
            seen[entry] = 1'b1;
            if (position == int'(count[ns]) - 1 && entry != tail[ns]) list_ok = 1'b0;
            entry = next_mem[entry];
          end
        end
      end
    end
    for (int tag = 0; tag < int'(NumTags); tag++) begin
      if (busy[tag] && (32'(tag_ns[tag]) >= NumNs || buf_mem[tag] != tag_buf[tag])) list_ok = 1'b0;
    end
  end

  // Scheduler pointers and what is left of each quantum
  logic sched_ok;

  always_comb begin
    sched_ok = 32'(dom_ptr) < NumDomains;
    if (sched_ok && sum_t'(dom_left) >= quantum(dom_cfg[dom_ptr].sha_weight)) sched_ok = 1'b0;
    for (int dom = 0; dom < int'(NumDomains); dom++) begin
      if (32'(ns_ptr[dom]) >= NumNs) sched_ok = 1'b0;
      else if (ns_dom(ns_ptr[dom]) != dom && ns_left[dom] != '0) sched_ok = 1'b0;
      else if (sum_t'(ns_left[dom]) >= quantum(ns_cfg[ns_ptr[dom]].sha_weight)) sched_ok = 1'b0;
    end
  end

  // Jobs to others that can still come before a waiting domain's own: the
  // rest of the current quantum, the job in flight, and one quantum of every
  // domain between the pointer and it. A domain at the pointer with its
  // quantum spent goes to the back.
  logic [NumDomains-1:0] dom_waiting;
  logic [     NumNs-1:0] ns_busy;
  logic                  wait_ok;

  always_comb begin
    ns_busy = '0;
    for (int tag = 0; tag < int'(NumTags); tag++) begin
      for (int ns = 0; ns < int'(NumNs); ns++) begin
        if (busy[tag] && 32'(tag_ns[tag]) == ns) ns_busy[ns] = 1'b1;
      end
    end
    dom_waiting = '0;
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      if (ns_busy[ns]) dom_waiting[ns_dom(NsIndexW'(ns))] = 1'b1;
    end
  end

  logic dom_wait_ok;
  logic ns_wait_ok;

  assign wait_ok = dom_wait_ok && ns_wait_ok;

  always_comb begin
    sum_t others;
    sum_t ahead;
    logic between;
    int   other;

    dom_wait_ok = 1'b1;
    others = '0;
    ahead = '0;
    between = 1'b0;
    other = 0;
    for (int dom = 0; dom < int'(NumDomains); dom++) begin
      others = '0;
      for (int index = 0; index < int'(NumDomains); index++) begin
        if (index != dom) others = others + quantum(dom_cfg[index].sha_weight);
      end

      between = 1'b1;
      if (32'(dom_ptr) == dom) begin
        ahead = (flight || dom_left != '0) ? '0 : others;
      end else begin
        ahead = sum_t'(flight) + sum_t'(dom_left);
        for (int step = 1; step < int'(NumDomains); step++) begin
          other = int'(dom_ptr) + step;
          if (other >= int'(NumDomains)) other = other - int'(NumDomains);
          if (other == dom) between = 1'b0;
          if (between) ahead = ahead + quantum(dom_cfg[other].sha_weight);
        end
      end
      if (dom_waiting[dom] && sum_t'(dom_wait[dom]) + ahead > others) dom_wait_ok = 1'b0;
    end
  end

  always_comb begin
    int unsigned dom;
    logic dom_flight;
    sum_t others;
    sum_t ahead;
    logic between;
    int other;

    ns_wait_ok = 1'b1;
    dom = 0;
    dom_flight = 1'b0;
    others = '0;
    ahead = '0;
    between = 1'b0;
    other = 0;
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      dom = ns_dom(NsIndexW'(ns));
      dom_flight = flight && 32'(flight_domain) == dom;
      others = '0;
      for (int index = 0; index < int'(NumNs); index++) begin
        if (index != ns && ns_dom(NsIndexW'(index)) == dom)
          others = others + quantum(ns_cfg[index].sha_weight);
      end

      between = 1'b1;
      if (32'(ns_ptr[dom]) == ns) begin
        ahead = (dom_flight || ns_left[dom] != '0) ? '0 : others;
      end else begin
        ahead = sum_t'(dom_flight) + sum_t'(ns_left[dom]);
        for (int step = 1; step < int'(NumNs); step++) begin
          other = int'(ns_ptr[dom]) + step;
          if (other >= int'(NumNs)) other = other - int'(NumNs);
          if (other == ns) between = 1'b0;
          if (between && ns_dom(NsIndexW'(other)) == dom)
            ahead = ahead + quantum(ns_cfg[other].sha_weight);
        end
      end
      if (ns_busy[ns] && sum_t'(ns_wait[ns]) + ahead > others) ns_wait_ok = 1'b0;
    end
  end

`ifdef FORMAL
  assert property (@(posedge clk) !rst_n || (pipe_ok && list_ok && sched_ok && wait_ok));
`else
  assert property (@(posedge clk) disable iff (!rst_n) pipe_ok)
  else $error("SHA dispatcher pipeline disagrees with the waiting requests");
  assert property (@(posedge clk) disable iff (!rst_n) list_ok)
  else $error("SHA dispatcher lists disagree with the waiting requests");
  assert property (@(posedge clk) disable iff (!rst_n) sched_ok)
  else $error("SHA dispatcher pointer or quantum out of range");
  assert property (@(posedge clk) disable iff (!rst_n) wait_ok)
  else $error("SHA dispatcher owes more jobs to others than its bound allows");
`endif

endmodule
