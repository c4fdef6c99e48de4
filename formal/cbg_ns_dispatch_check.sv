// Pick rules of the namespace dispatcher: picks come from eligible namespaces
// with a command waiting, and a waiting namespace is picked within its bound
module cbg_ns_dispatch_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 2,
    parameter int unsigned NumSlots = 4,
    parameter int unsigned CostWidth = 1,
    parameter int unsigned WaitW = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input ns_cfg_t                 ns_cfg      [NumNs],
    input logic                    append_valid,
    input ns_t                     append_ns,
    input slot_t                   append_slot,
    input logic    [CostWidth-1:0] append_cost,
    input logic    [    NumNs-1:0] ns_eligible,
    input logic    [    NumNs-1:0] cmd_ns_ready,
    input logic                    pick_valid,
    input ns_t                     pick_ns,
    input slot_t                   pick_slot
);

`ifdef CBG_BOUND_ADJUST
  localparam int BoundAdjust = `CBG_BOUND_ADJUST;
`else
  localparam int BoundAdjust = 0;
`endif
  localparam int unsigned MaxCost = 2 ** CostWidth - 1;
  localparam int unsigned SlotIndexW = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned QueuedW = $clog2(NumSlots + 1);

  typedef logic [WaitW-1:0] wait_t;

  function automatic int unsigned quantum(input logic [7:0] weight);
    return (weight == '0) ? 1 : int'(weight);
  endfunction

  logic  [NumSlots-1:0] slot_busy;
  logic  [ QueuedW-1:0] queued    [NumNs];
  logic  [   NumNs-1:0] waiting;
  wait_t                ns_bound  [NumNs];
  wait_t                ns_wait   [NumNs];

  // Commands queued per namespace and slots in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
      for (int ns = 0; ns < int'(NumNs); ns++) queued[ns] <= '0;
    end else begin
      for (int slot = 0; slot < int'(NumSlots); slot++) begin
        if (append_valid && 32'(append_slot) == slot) slot_busy[slot] <= 1'b1;
        else if (pick_valid && 32'(pick_slot) == slot) slot_busy[slot] <= 1'b0;
      end
      for (int ns = 0; ns < int'(NumNs); ns++) begin
        queued[ns] <= queued[ns] + QueuedW'(append_valid && 32'(append_ns) == ns) -
            QueuedW'(pick_valid && 32'(pick_ns) == ns);
      end
    end
  end

  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      waiting[ns] = queued[ns] != '0 && ns_eligible[ns] && cmd_ns_ready[ns];
    end
  end

  // Bound from the quanta. A turn spends at most the holder's quantum plus a
  // carry below MaxCost, a holder that loses eligibility gives up what it has
  // left, and the next turn goes to the first eligible namespace after the
  // holder. A waiting namespace therefore sees at most one turn of every
  // other namespace per turn of its own, and it needs as many turns as its
  // quantum takes to reach MaxCost. With two namespaces and unit costs, as
  // proved, this is the other one's quantum.
  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      int unsigned rounds;
      int unsigned others;
      rounds = (MaxCost + quantum(ns_cfg[ns].dispatch_weight) - 1) /
          quantum(ns_cfg[ns].dispatch_weight);
      others = 0;
      for (int other = 0; other < int'(NumNs); other++) begin
        if (other != ns) others += quantum(ns_cfg[other].dispatch_weight) + MaxCost - 1;
      end
      ns_bound[ns] = wait_t'(int'(rounds * others) + BoundAdjust);
    end
  end

  // Picks of others while one waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < int'(NumNs); ns++) ns_wait[ns] <= '0;
    end else begin
      for (int ns = 0; ns < int'(NumNs); ns++) begin
        if (!waiting[ns] || (pick_valid && 32'(pick_ns) == ns)) ns_wait[ns] <= '0;
        else if (pick_valid && ns_wait[ns] != '1) ns_wait[ns] <= ns_wait[ns] + 1'b1;
      end
    end
  end

  // Contract of the slot stage: known namespaces, free slots, a cost of one
  // unit or more, and weights held
  logic    append_ok;
  logic    config_held;
  ns_cfg_t ns_cfg_q    [NumNs];

  assign append_ok = !append_valid || (32'(append_ns) < NumNs && 32'(append_slot) < NumSlots &&
                                       !slot_busy[append_slot[SlotIndexW-1:0]] && append_cost != '0);

  always_ff @(posedge clk) ns_cfg_q <= ns_cfg;

  always_comb begin
    config_held = 1'b1;
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      if (ns_cfg[ns].dispatch_weight != ns_cfg_q[ns].dispatch_weight) config_held = 1'b0;
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assume property (@(posedge clk) !rst_n || append_ok);
  assume property (@(posedge clk) !started || config_held);
`else
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> append_ok)
  else $error("append with a busy slot, an unknown namespace or no cost");
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> config_held)
  else $error("dispatch weights changed under traffic");
`endif

  // A pick takes a queued command of an eligible namespace
  logic pick_ok;

  assign pick_ok = 32'(pick_ns) < NumNs && waiting[pick_ns[$clog2(NumNs)-1:0]];

  assert property (@(posedge clk) !rst_n || !pick_valid || pick_ok);

  // Bounded wait
  for (genvar ns = 0; ns < NumNs; ns++) begin : g_wait
    assert property (@(posedge clk) !rst_n || ns_wait[ns] <= ns_bound[ns]);
  end

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_ok)
  else $error("pick of namespace %0d, which has no eligible command", pick_ns);
  for (genvar ns = 0; ns < NumNs; ns++) begin : g_wait_sva
    assert property (@(posedge clk) disable iff (!rst_n) waiting[ns] |-> ns_wait[ns] <= ns_bound[ns])
    else $error("namespace %0d waited past %0d picks of others", ns, ns_bound[ns]);
  end
`endif

endmodule
