// SHA dispatcher with free requests and fixed weights for the prover
module cbg_formal_sha_dispatch
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 4,
    parameter int unsigned NumDomains = 3,
    parameter int unsigned NumTags = 3,
    parameter int BoundAdjust = 0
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
      OverflowEntries: 2,
      MaxBurst: 1,
      AdminSlots: 1,
      DramIdW: 2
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

endmodule
