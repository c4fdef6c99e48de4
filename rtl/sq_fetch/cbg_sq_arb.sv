// SQ arbiter over a registered request vector. The admin queue wins over every
// I/O queue. In round-robin mode one round-robin arbiter covers all I/O queues,
// and in weighted mode the urgent class is served strictly first while high,
// medium and low share the rest by per-class credits counted in SQEs. The
// caller registers the grant and charges the issued burst back a few cycles
// later.
module cbg_sq_arb
  import cbg_pkg::*;
#(
    parameter int unsigned NumQueues  = 129,
    parameter int unsigned BurstWidth = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic      [ NumQueues-1:0] req,
    input  sq_prio_e                   prio         [NumQueues],
    input  arb_mode_e                  mode,
    input  logic      [           7:0] weight_high,
    input  logic      [           7:0] weight_medium,
    input  logic      [           7:0] weight_low,
    input  logic                       enable,
    input  logic                       charge_valid,
    input  sq_prio_e                   charge_prio,
    input  logic      [BurstWidth-1:0] charge_count,
    output logic                       grant_valid,
    output qid_t                       grant_qid
);

  localparam int unsigned IoQueues = NumQueues - 1;
  localparam int unsigned IoIndexWidth = $clog2(IoQueues);
  localparam int unsigned Classes = 4;
  localparam int unsigned WeightedClasses = 3;
  localparam int unsigned CreditWidth = 11;

  typedef logic signed [CreditWidth-1:0] credit_t;
  typedef logic [1:0] class_t;

  logic    [       IoQueues-1:0] io_req;
  logic    [       IoQueues-1:0] class_req         [        Classes];
  logic    [        Classes-1:0] class_valid;
  logic    [   IoIndexWidth-1:0] class_index       [        Classes];
  logic    [        Classes-1:0] class_accept;
  // Only the grant index of each class is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [       IoQueues-1:0] class_gnt         [        Classes];
  /* verilator lint_on UNUSEDSIGNAL */

  credit_t                       credit_q          [WeightedClasses];
  credit_t                       weight            [WeightedClasses];
  logic    [WeightedClasses-1:0] credit_positive;
  credit_t                       refilled          [WeightedClasses];
  logic    [WeightedClasses-1:0] refilled_positive;
  logic                          admin_wins;
  logic                          io_valid;
  class_t                        chosen;
  logic                          reload;

  assign io_req = req[NumQueues-1:1];

  // Class vectors
  always_comb begin
    for (int c = 0; c < int'(Classes); c++) begin
      for (int i = 0; i < int'(IoQueues); i++) begin
        if (mode == ArbRoundRobin) class_req[c][i] = (c == 0) && io_req[i];
        else class_req[c][i] = io_req[i] && (prio[i+1] == sq_prio_e'(c));
      end
    end
  end

  // Per-class round robin
  for (genvar c = 0; c < Classes; c++) begin : g_class
    cbg_rr_arb #(
        .Requesters(IoQueues)
    ) u_rr (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (class_req[c]),
        .hold     (1'b0),
        .accept   (class_accept[c]),
        .gnt_valid(class_valid[c]),
        .gnt      (class_gnt[c]),
        .gnt_index(class_index[c])
    );
  end

  // Weighted class choice
  assign weight[0] = (weight_high == '0) ? credit_t'(1) : credit_t'(weight_high);
  assign weight[1] = (weight_medium == '0) ? credit_t'(1) : credit_t'(weight_medium);
  assign weight[2] = (weight_low == '0) ? credit_t'(1) : credit_t'(weight_low);

  always_comb begin
    for (int k = 0; k < int'(WeightedClasses); k++) begin
      credit_positive[k] = credit_q[k] > 0;
    end
  end

  // A class runs while it has credit. Once every requesting class is out of
  // credit, each weight is added again, so a class that overran its credit
  // (charges come two cycles after the grant) gets that much less next round.
  always_comb begin
    for (int k = 0; k < int'(WeightedClasses); k++) begin
      refilled[k] = credit_positive[k] ? weight[k] : credit_q[k] + weight[k];
      refilled_positive[k] = refilled[k] > 0;
    end
  end

  always_comb begin
    reload = 1'b0;
    chosen = class_t'(PrioUrgent);
    if (class_valid[0]) chosen = class_t'(PrioUrgent);
    else if (class_valid[1] && credit_positive[0]) chosen = class_t'(PrioHigh);
    else if (class_valid[2] && credit_positive[1]) chosen = class_t'(PrioMedium);
    else if (class_valid[3] && credit_positive[2]) chosen = class_t'(PrioLow);
    else begin
      reload = 1'b1;
      if (class_valid[1] && refilled_positive[0]) chosen = class_t'(PrioHigh);
      else if (class_valid[2] && refilled_positive[1]) chosen = class_t'(PrioMedium);
      else if (class_valid[3] && refilled_positive[2]) chosen = class_t'(PrioLow);
      else if (class_valid[1]) chosen = class_t'(PrioHigh);
      else if (class_valid[2]) chosen = class_t'(PrioMedium);
      else chosen = class_t'(PrioLow);
    end
  end

  assign admin_wins = req[0];
  assign io_valid = class_valid != '0;
  assign grant_valid = enable && (admin_wins || io_valid);

  always_comb begin
    grant_qid = '0;
    if (!admin_wins) grant_qid = qid_t'(class_index[chosen]) + 1'b1;
  end

  always_comb begin
    class_accept = '0;
    if (enable && !admin_wins && io_valid) class_accept[chosen] = 1'b1;
  end

  // Credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(WeightedClasses); k++) credit_q[k] <= '0;
    end else if (mode == ArbWeighted) begin
      for (int k = 0; k < int'(WeightedClasses); k++) begin
        credit_t base;
        base = (grant_valid && !admin_wins && chosen != class_t'(PrioUrgent) && reload) ?
            refilled[k] : credit_q[k];
        if (charge_valid && charge_prio == sq_prio_e'(k + 1)) begin
          base = base - credit_t'(charge_count);
        end
        credit_q[k] <= base;
      end
    end
  end

`ifndef SYNTHESIS
  // Bounded wait. A queue that keeps its request is granted before
  // WaitBound grants go to other queues of its class. Across classes in
  // weighted mode there is no bound because urgent queues are strict.
  localparam int unsigned WaitBound = IoQueues - 1;
  localparam int unsigned WaitWidth = $clog2(IoQueues + 1);

  logic [WaitWidth-1:0] wait_count [IoQueues];
  logic                 io_granted;
  logic [ IoQueues-1:0] io_grant;

  assign io_granted = grant_valid && !admin_wins;

  always_comb begin
    io_grant = '0;
    if (io_granted) io_grant[grant_qid-1] = 1'b1;
  end

  for (genvar i = 0; i < IoQueues; i++) begin : g_wait
    logic same_class;

    assign same_class = (mode == ArbRoundRobin) || (prio[i+1] == prio[grant_qid]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_count[i] <= '0;
      else if (!io_req[i] || io_grant[i]) wait_count[i] <= '0;
      else if (io_granted && same_class && wait_count[i] != '1)
        wait_count[i] <= wait_count[i] + 1'b1;
    end

    // One clocked expression each, with reset folded in, so a proof can take them as they are
    assert property (@(posedge clk) !rst_n || 32'(wait_count[i]) <= WaitBound)
    else $error("queue %0d waited past %0d grants", i + 1, WaitBound);
  end

  // Admin queue first
  assert property (@(posedge clk) !rst_n || !(enable && req[0]) || (grant_valid && grant_qid == '0))
  else $error("admin queue not granted first");

  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid || req[grant_qid])
  else $error("grant without request");
`endif

endmodule
