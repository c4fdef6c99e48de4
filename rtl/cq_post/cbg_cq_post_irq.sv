// Interrupt coalescing per CQ. Each CQE whose write response came back counts
// toward its CQ, and a CQ asks for its vector once the count passes
// coalesce_count or its oldest unsignalled CQE has waited coalesce_time ticks
// of 256 cycles. The request is held until msix_ready, and CQEs that arrive
// meanwhile are covered by it.
module cbg_cq_post_irq
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     written_valid,
    input  qid_t                     written_cqid,
    input  logic [Cfg.NumQueues-1:0] irq_enabled,
    input  logic [      VectorW-1:0] vector        [Cfg.NumQueues],
    input  logic [              7:0] coalesce_count[Cfg.NumQueues],
    input  logic [              7:0] coalesce_time [Cfg.NumQueues],
    output logic                     msix_valid,
    input  logic                     msix_ready,
    output logic [      VectorW-1:0] msix_vector,
    output logic                     msix_sent
);

  localparam int unsigned NumCq = Cfg.NumQueues;
  localparam int unsigned CqIndexW = $clog2(NumCq);

  logic [         7:0] prescale;
  logic                tick;
  logic [         8:0] unsignalled [NumCq];
  logic [         7:0] waited      [NumCq];
  logic [   NumCq-1:0] due;
  logic [   NumCq-1:0] requests;
  logic                grant_valid;
  logic [   NumCq-1:0] grant;
  logic [CqIndexW-1:0] grant_index;
  logic [CqIndexW-1:0] request_cq;
  logic                accepted;
  logic                load;

  assign tick = prescale == 8'hFF;
  assign accepted = msix_valid && msix_ready;
  assign load = !msix_valid && grant_valid;
  assign msix_sent = accepted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prescale <= '0;
    else prescale <= prescale + 8'd1;
  end

  // Coalescing state
  for (genvar cq = 0; cq < NumCq; cq++) begin : g_cq
    logic arriving;
    logic cleared;

    assign arriving = written_valid && 32'(written_cqid) == cq && irq_enabled[cq];
    assign cleared = accepted && 32'(request_cq) == cq;
    assign due[cq] = irq_enabled[cq] && unsignalled[cq] != '0 &&
        (unsignalled[cq] > 9'(coalesce_count[cq]) ||
         (coalesce_time[cq] != '0 && waited[cq] >= coalesce_time[cq]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unsignalled[cq] <= '0;
        waited[cq] <= '0;
      end else begin
        if (cleared || unsignalled[cq] == '0) begin
          unsignalled[cq] <= 9'(arriving);
          waited[cq] <= '0;
        end else begin
          if (arriving && unsignalled[cq] != '1) unsignalled[cq] <= unsignalled[cq] + 9'd1;
          if (tick && waited[cq] != '1) waited[cq] <= waited[cq] + 8'd1;
        end
      end
    end
  end

  // Vector request
  assign requests = due;

  cbg_rr_arb #(
      .Requesters(NumCq)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(requests),
      .hold(1'b0),
      .accept(load),
      .gnt_valid(grant_valid),
      .gnt(grant),
      .gnt_index(grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_valid  <= 1'b0;
      msix_vector <= '0;
      request_cq  <= '0;
    end else if (load) begin
      msix_valid  <= 1'b1;
      msix_vector <= vector[grant_index];
      request_cq  <= grant_index;
    end else if (accepted) begin
      msix_valid <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // MSI-X handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_valid && !msix_ready |=> msix_valid && $stable(
      msix_vector
  ))
  else $error("MSI-X request dropped before ready");
  assert property (@(posedge clk) disable iff (!rst_n) msix_valid |-> unsignalled[request_cq] != '0)
  else $error("MSI-X request with nothing to signal");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~requests) == '0)
  else $error("grant without a due CQ");
`endif

endmodule
