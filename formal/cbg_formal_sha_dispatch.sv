// SHA dispatcher with free requests and fixed weights for the prover
module cbg_formal_sha_dispatch
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 4,
    parameter int unsigned NumDomains = 3,
    parameter int unsigned NumTags = 3,
    parameter int BoundAdjust = 0,
    parameter bit CoverBounds = 1'b0
) (
    input logic          clk,
    input logic          rst_n,
    input logic          req_valid,
    input logic    [1:0] req_tag,
    input logic    [1:0] req_ns,
    input buf_id_t       req_buf,
    input logic          job_ready
);

  localparam cbg_cfg_t Cfg = '{
      NumEngines: 1,
      NumBufs: 4,
      NumTags: NumTags,
      NumSlots: 8,
      NumQueues: 2,
      NumNs: NumNs,
      NumDomains: NumDomains,
      CacheBytes: 4096,
      CacheWays: 2,
      NumMshrs: 2,
      HostReads: 2,
      HostReadBeats: 64,
      OverflowEntries: 2,
      MaxBurst: 1,
      AdminSlots: 1,
      DramIdW: 2,
      Sgl: 0,
      NumLz4: 1,
      NumLz4Dec: 1
  };

  // Namespaces 0 and 1 share domain 0, and weight 0 counts as 1
  localparam logic [7:0] DomWeight[3] = '{8'd3, 8'd0, 8'd2};
  localparam logic [7:0] NsWeight[4] = '{8'd2, 8'd1, 8'd4, 8'd1};
  localparam int unsigned NsDomain[4] = '{0, 0, 1, 2};

  ns_cfg_t ns_cfg[NumNs];
  dom_cfg_t dom_cfg[NumDomains];

  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      ns_cfg[ns] = '0;
      ns_cfg[ns].domain = dom_t'(NsDomain[ns]);
      ns_cfg[ns].sha_weight = NsWeight[ns];
    end
    for (int dom = 0; dom < int'(NumDomains); dom++) begin
      dom_cfg[dom] = '0;
      dom_cfg[dom].sha_weight = DomWeight[dom];
    end
  end

  sha_req_t req;
  logic     req_ready;
  logic     job_valid;
  sha_req_t job;
  logic     pending;

  always_comb begin
    req = '0;
    req.tag = tag_t'(req_tag);
    req.ns = ns_t'(req_ns);
    req.buf_id = req_buf;
    req.domain = ns_cfg[req_ns].domain;
  end

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_sha_dispatch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (req),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job      (job),
      .ns_cfg   (ns_cfg),
      .dom_cfg  (dom_cfg),
      .pending  (pending)
  );

  cbg_sha_dispatch_check #(
      .NumNs      (NumNs),
      .NumDomains (NumDomains),
      .NumTags    (NumTags),
      .BoundAdjust(BoundAdjust)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (req),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job      (job),
      .ns_cfg   (ns_cfg),
      .dom_cfg  (dom_cfg)
  );

  // Induction invariants
  cbg_sha_dispatch_invariants #(
      .NumNs     (NumNs),
      .NumDomains(NumDomains),
      .NumTags   (NumTags)
  ) u_invariants (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (ns_cfg),
      .dom_cfg       (dom_cfg),
      .dom_ptr       (u_dut.dom_ptr_q),
      .dom_left      (u_dut.dom_left_q),
      .ns_ptr        (u_dut.ns_ptr_q),
      .ns_left       (u_dut.ns_left_q),
      .count         (u_dut.count_q),
      .ns_waiting    (u_dut.ns_waiting_q),
      .ns_domain     (u_dut.ns_domain_q),
      .head          (u_dut.head_q),
      .tail          (u_dut.tail_q),
      .read_valid    (u_dut.read_valid_q),
      .deliver_valid (u_dut.deliver_valid_q),
      .job_valid     (u_dut.job_valid_q),
      .read_ns       (u_dut.read_ns_q),
      .deliver_ns    (u_dut.deliver_ns_q),
      .read_domain   (u_dut.read_domain_q),
      .deliver_domain(u_dut.deliver_domain_q),
      .read_tag      (u_dut.read_tag_q),
      .deliver_tag   (u_dut.deliver_tag_q),
      .read_follow   (u_dut.read_follow_q),
      .deliver_follow(u_dut.deliver_follow_q),
      .job           (u_dut.job_q),
      .next_mem      (u_dut.u_next_ram.g_flops.memory),
      .next_read     (u_dut.next_tag),
      .buf_mem       (u_dut.u_buf_ram.g_flops.memory),
      .buf_read      (u_dut.buf_data),
      .busy          (u_check.busy),
      .tag_ns        (u_check.tag_ns),
      .tag_buf       (u_check.tag_buf),
      .dom_wait      (u_check.dom_wait),
      .ns_wait       (u_check.ns_wait)
  );

  // Every wait reaches its bound, so a bound one lower fails
  if (CoverBounds) begin : g_cover
    for (genvar dom = 0; dom < NumDomains; dom++) begin : g_dom
      cover property (@(posedge clk) rst_n && u_check.dom_wait[dom] == u_check.dom_bound[dom]);
    end
    for (genvar ns = 0; ns < NumNs; ns++) begin : g_ns
      cover property (@(posedge clk) rst_n && u_check.ns_wait[ns] == u_check.ns_bound[ns]);
    end
  end

endmodule
