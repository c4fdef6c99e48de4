// Grant rules of the SQ arbiter: admin first, and a bounded wait in each class
module cbg_arb_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumQueues = 129,
    localparam int unsigned IoQueues = NumQueues - 1,
    localparam int unsigned WaitBound = IoQueues - 1,
    localparam int unsigned WaitW = $clog2(IoQueues + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic      [NumQueues-1:0] req,
    input sq_prio_e                  prio       [NumQueues],
    input arb_mode_e                 mode,
    input logic                      enable,
    input logic                      grant_valid,
    input qid_t                      grant_qid
);

  logic [IoQueues-1:0] other_grant;
  logic [IoQueues-1:0][WaitW-1:0] wait_count;
  logic io_grant;

  assign io_grant = grant_valid && grant_qid != '0;

  // Grants to another queue of the same class
  always_comb begin
    for (int queue = 0; queue < int'(IoQueues); queue++) begin
      other_grant[queue] = io_grant && 32'(grant_qid) != queue + 1 &&
          (mode == ArbRoundRobin || prio[queue+1] == prio[grant_qid]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else begin
      for (int queue = 0; queue < int'(IoQueues); queue++) begin
        if (!req[queue+1] || (io_grant && 32'(grant_qid) == queue + 1)) wait_count[queue] <= '0;
        else if (other_grant[queue] && wait_count[queue] != '1)
          wait_count[queue] <= wait_count[queue] + 1'b1;
      end
    end
  end

  // Configuration held while the arbiter runs
  arb_mode_e mode_q;
  sq_prio_e  prio_q      [NumQueues];
  logic      config_held;

  always_ff @(posedge clk) begin
    mode_q <= mode;
    prio_q <= prio;
  end

  always_comb begin
    config_held = mode == mode_q;
    for (int queue = 0; queue < int'(NumQueues); queue++) begin
      if (prio[queue] != prio_q[queue]) config_held = 1'b0;
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assume property (@(posedge clk) !started || config_held);
`else
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> config_held)
  else $error("arbitration mode or priority changed under traffic");
`endif

  // Grant only to a requester, admin queue first
  assert property (@(posedge clk) !rst_n || !grant_valid || (32'(grant_qid) < NumQueues && req[grant_qid]));
  assert property (@(posedge clk) !rst_n || !enable || !req[0] || (grant_valid && grant_qid == '0));

  // At most WaitBound grants to others of the class before a queue's own
  for (genvar queue = 0; queue < IoQueues; queue++) begin : g_wait
    assert property (@(posedge clk) !rst_n || 32'(wait_count[queue]) <= WaitBound);
  end

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> req[grant_qid])
  else $error("grant to queue %0d, which does not request", grant_qid);
  assert property (@(posedge clk) disable iff (!rst_n) enable && req[0] |-> grant_valid && grant_qid == '0)
  else $error("admin queue not granted first");
  for (genvar queue = 0; queue < IoQueues; queue++) begin : g_wait_sva
    assert property (@(posedge clk) disable iff (!rst_n) req[queue+1] |-> 32'(wait_count[queue]) <= WaitBound)
    else $error("queue %0d waited past %0d grants in its class", queue + 1, WaitBound);
  end
`endif

endmodule
