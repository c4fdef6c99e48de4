// Namespace dispatcher with free eligibility and fixed weights for the prover
module cbg_formal_ns_dispatch
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 2,
    parameter int unsigned NumSlots = 4,
    parameter int unsigned CostWidth = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  append_valid,
    input ns_t                   append_ns,
    input slot_t                 append_slot,
    input logic  [CostWidth-1:0] append_cost,
    input logic  [    NumNs-1:0] ns_eligible,
    input logic  [    NumNs-1:0] cmd_ns_ready,
    input logic                  cmd_ready
);

  localparam logic [7:0] Weight[2] = '{8'd2, 8'd1};

  ns_cfg_t   ns_cfg         [NumNs];
  logic      cmd_valid;
  cmd_t      cmd;
  logic      dispatch_valid;
  dispatch_t dispatch;

  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      ns_cfg[ns] = '0;
      ns_cfg[ns].dispatch_weight = Weight[ns];
    end
  end

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_sq_dispatch #(
      .NumNs    (NumNs),
      .NumSlots (NumSlots),
      .CostWidth(CostWidth)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (ns_cfg),
      .store_valid   (1'b0),
      .store_cmd     ('0),
      .append_valid  (append_valid),
      .append_ns     (append_ns),
      .append_slot   (append_slot),
      .append_cost   (append_cost),
      .ns_eligible   (ns_eligible),
      .cmd_ns_ready  (cmd_ns_ready),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .dispatch_valid(dispatch_valid),
      .dispatch      (dispatch)
  );

  // Helper invariants for the induction, written for two namespaces and unit
  // costs. Every list is a chain of distinct busy slots from head to tail, the
  // chains together hold every busy slot, only the holder has deficit, the
  // turn pointer sits just past the holder, and the picks a namespace has
  // seen while it waits plus the holder's deficit stay within the holder's
  // quantum.
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);

  function automatic int unsigned quantum(input int unsigned ns);
    return (Weight[ns] == '0) ? 1 : int'(Weight[ns]);
  endfunction

  logic lists_ok;
  logic turns_ok;

  always_comb begin
    slot_t chain[NumNs][NumSlots];
    logic [SlotCountW-1:0] busy_slots;
    logic [SlotCountW-1:0] listed;
    lists_ok   = 1'b1;
    busy_slots = '0;
    listed     = '0;
    for (int slot = 0; slot < int'(NumSlots); slot++) begin
      busy_slots += SlotCountW'(u_dut.u_wait_check.slot_busy[slot]);
    end

    // Each list as a chain through the link RAM
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      int unsigned count;
      count = 32'(u_dut.count_q[ns]);
      listed += SlotCountW'(count);
      if (count != 32'(u_dut.u_wait_check.queued[ns])) lists_ok = 1'b0;
      if (count >= 1 && u_dut.head_q[ns].cost == '0) lists_ok = 1'b0;
      if (count >= 2 && u_dut.second_eff[ns].cost == '0) lists_ok = 1'b0;
      if (count >= 1 && 32'(u_dut.tail_q[ns]) >= NumSlots) lists_ok = 1'b0;
      chain[ns][0] = u_dut.head_q[ns].slot;
      chain[ns][1] = u_dut.second_eff[ns].slot;
      for (int link = 2; link < int'(NumSlots); link++) begin
        logic [CostWidth+SlotW-1:0] word;
        word = u_dut.u_link_ram.g_flops.memory[SlotIndexW'(chain[ns][link-1])];
        chain[ns][link] = slot_t'(word >> CostWidth);
        if (32'(link) < count && word[CostWidth-1:0] == '0) lists_ok = 1'b0;
      end
      for (int link = 0; link < int'(NumSlots); link++) begin
        if (32'(link) < count) begin
          if (32'(chain[ns][link]) >= NumSlots) lists_ok = 1'b0;
          if (!u_dut.u_wait_check.slot_busy[SlotIndexW'(chain[ns][link])]) lists_ok = 1'b0;
          if (32'(link) + 1 == count && chain[ns][link] != u_dut.tail_q[ns]) lists_ok = 1'b0;
        end
      end
    end

    // No slot in two places
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      for (int link = 0; link < int'(NumSlots); link++) begin
        for (int other = 0; other < int'(NumNs); other++) begin
          for (int later = 0; later < int'(NumSlots); later++) begin
            if ((other != ns || later != link) && 32'(link) < 32'(u_dut.count_q[ns]) &&
                32'(later) < 32'(u_dut.count_q[other]) && chain[other][later] == chain[ns][link]) begin
              lists_ok = 1'b0;
            end
          end
        end
      end
    end
    if (busy_slots != listed) lists_ok = 1'b0;
    if (u_dut.link_pending && 32'(u_dut.link_ns) >= NumNs) lists_ok = 1'b0;
    if (u_dut.link_pending && 32'(u_dut.count_q[u_dut.link_ns[0]]) < 2) lists_ok = 1'b0;
  end

  always_comb begin
    turns_ok = 1'b1;
    if (32'(u_dut.current_q) >= NumNs) turns_ok = 1'b0;

    // Pointer just past the holder
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      logic after;
      after = !u_dut.current_valid_q || 32'(ns) > 32'(u_dut.current_q);
      if (u_dut.u_ns_rr.mask_q[ns] != after) turns_ok = 1'b0;
    end

    for (int ns = 0; ns < int'(NumNs); ns++) begin
      int unsigned other;
      int unsigned spent;
      logic holder;
      logic other_holder;
      other = 1 - ns;
      holder = u_dut.current_valid_q && 32'(u_dut.current_q) == ns;
      other_holder = u_dut.current_valid_q && 32'(u_dut.current_q) == other;
      spent = 32'(u_dut.u_wait_check.ns_wait[ns]);

      // Deficit only with the turn, and at most one quantum
      if (!holder && u_dut.deficit_q[ns] != '0) turns_ok = 1'b0;
      if (u_dut.count_q[ns] == '0 && u_dut.deficit_q[ns] != '0) turns_ok = 1'b0;
      if (32'(u_dut.deficit_q[ns]) > quantum(ns)) turns_ok = 1'b0;

      // Picks seen while waiting
      if (!u_dut.current_valid_q && spent != 0) turns_ok = 1'b0;
      if (other_holder && spent + 32'(u_dut.deficit_q[other]) > quantum(other)) turns_ok = 1'b0;
      if (holder && spent > quantum(other)) turns_ok = 1'b0;
      if (holder && spent != 0 && 32'(u_dut.deficit_q[ns]) != quantum(ns)) turns_ok = 1'b0;
    end
  end

  assert property (@(posedge clk) !rst_n || lists_ok);
  assert property (@(posedge clk) !rst_n || turns_ok);

endmodule
