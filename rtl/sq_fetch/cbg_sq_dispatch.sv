// Namespace dispatcher. Checked I/O commands wait in one linked list per
// namespace (next pointers in a RAM indexed by slot, the first two entries in
// flops) and leave by deficit round robin, with each namespace's quantum set
// by its dispatch weight in 4 KiB units. A turn that ends through lost
// eligibility gives up its deficit, and the next turn goes to the first
// eligible namespace after the holder, so a waiting namespace sees at most one
// turn of every other one per turn of its own. A namespace has at most two
// picks that ns_eligible does not show yet, so a token bucket is overshot by
// at most two commands. The command fields wait in a slot RAM and the
// namespace mode bits are sampled when the command leaves.
module cbg_sq_dispatch
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 32,
    parameter int unsigned NumSlots = 1024,
    parameter int unsigned CostWidth = 17,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type dispatch_t = cbg_pkg::dispatch_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  ns_cfg_t                   ns_cfg        [NumNs],
    input  logic                      store_valid,
    input  cmd_t                      store_cmd,
    input  logic                      append_valid,
    input  ns_t                       append_ns,
    input  slot_t                     append_slot,
    input  logic      [CostWidth-1:0] append_cost,
    input  logic      [    NumNs-1:0] ns_eligible,
    input  logic      [    NumNs-1:0] cmd_ns_ready,
    output logic                      cmd_valid,
    input  logic                      cmd_ready,
    output cmd_t                      cmd,
    output logic                      dispatch_valid,
    output dispatch_t                 dispatch
);

  localparam int unsigned CountWidth = SlotW + 1;
  localparam int unsigned DeficitWidth = CostWidth + 1;
  localparam int unsigned NsIndexWidth = $clog2(NumNs);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned FlightLimit = 2;
  localparam int unsigned FlightWidth = $clog2(FlightLimit + 1);
  // The buckets register the pulse, then the level, then ns_eligible
  localparam int unsigned EligibleLag = 3;

  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [DeficitWidth-1:0] deficit_t;
  typedef logic [FlightWidth-1:0] flight_t;

  typedef struct packed {
    slot_t slot;
    cost_t cost;
  } link_t;

  typedef struct packed {
    cmd_t        cmd;
    logic [31:0] bytes;
  } out_entry_t;

  count_t                         count_q         [        NumNs];
  link_t                          head_q          [        NumNs];
  link_t                          second_q        [        NumNs];
  slot_t                          tail_q          [        NumNs];
  deficit_t                       deficit_q       [        NumNs];
  link_t                          second_eff      [        NumNs];
  flight_t                        flight_q        [        NumNs];
  logic       [  EligibleLag-2:0] seen_valid_q;
  ns_t                            seen_ns_q       [EligibleLag-1];

  logic                           link_pending;
  ns_t                            link_ns;
  link_t                          link_read;
  logic                           link_rd_en;
  slot_t                          link_rd_addr;
  logic                           link_wr_en;

  logic       [        NumNs-1:0] eligible;
  // Only the grant index is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [        NumNs-1:0] cand_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           cand_valid;
  logic       [ NsIndexWidth-1:0] cand_index;
  ns_t                            cand;
  ns_t                            current_q;
  logic                           current_valid_q;
  logic                           room;
  logic                           current_ok;
  logic                           current_turn;
  logic       [        NumNs-1:0] unblocked;
  logic       [        NumNs-1:0] funded;
  logic                           switch_ns;
  deficit_t                       cand_sum;
  logic                           cand_ok;
  logic                           pop_valid;
  ns_t                            pop_ns;

  logic                           stage1_valid;
  ns_t                            stage1_ns;
  logic                           stage2_valid;
  ns_t                            stage2_ns;
  cmd_t                           stored_cmd;
  out_entry_t                     out_in;
  out_entry_t                     out_entry;
  logic                           out_valid;
  // Only the assertions read out_in_ready, since picks wait for output room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [OutCountWidth-1:0] out_count;

  // Second entry, possibly still in the RAM output
  always_comb begin
    for (int n = 0; n < int'(NumNs); n++) begin
      second_eff[n] = (link_pending && link_ns == ns_t'(n)) ? link_read : second_q[n];
    end
  end

  // Picks not yet seen by the buckets
  // A pick counts until ns_eligible can show its dispatch pulse. Without the
  // limit, the pipeline and output FIFO let six commands past a bucket that
  // has already run dry, and those bursts also set the tail latency of other
  // namespaces. A limit of one would hold the turn too long and lengthen the
  // tail latency of other namespaces instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_valid_q <= '0;
      for (int stage = 0; stage < int'(EligibleLag) - 1; stage++) seen_ns_q[stage] <= '0;
      for (int n = 0; n < int'(NumNs); n++) flight_q[n] <= '0;
    end else begin
      seen_valid_q[0] <= dispatch_valid;
      seen_ns_q[0]    <= dispatch.ns;
      for (int stage = 1; stage < int'(EligibleLag) - 1; stage++) begin
        seen_valid_q[stage] <= seen_valid_q[stage-1];
        seen_ns_q[stage]    <= seen_ns_q[stage-1];
      end
      for (int n = 0; n < int'(NumNs); n++) begin
        logic pick;
        logic seen;
        pick = pop_valid && pop_ns == ns_t'(n);
        seen = seen_valid_q[EligibleLag-2] && seen_ns_q[EligibleLag-2] == ns_t'(n);
        flight_q[n] <= flight_q[n] + flight_t'(pick) - flight_t'(seen);
      end
    end
  end

  // Deficit round robin
  always_comb begin
    for (int n = 0; n < int'(NumNs); n++) begin
      eligible[n]  = (count_q[n] != '0) && ns_eligible[n] && cmd_ns_ready[n];
      unblocked[n] = flight_q[n] < flight_t'(FlightLimit);
      funded[n]    = deficit_q[n] >= deficit_t'(head_q[n].cost);
    end
  end

  // Next turn
  // The pointer moves only when the turn changes hands, so the search starts
  // just past the holder and the holder comes back only when no other
  // namespace is eligible. A pointer that followed the grant between turns
  // could land on the holder and give it a second quantum while another
  // namespace waits.
  cbg_rr_arb #(
      .Requesters(NumNs),
      .HoldGrant (1'b0)
  ) u_ns_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .hold     (1'b0),
      .accept   (switch_ns),
      .gnt_valid(cand_valid),
      .gnt      (cand_gnt),
      .gnt_index(cand_index)
  );

  // A namespace held back only by its unseen picks keeps its turn, and one
  // that gets the turn while held back waits for it. Passing the turn on
  // would cost it a round, so under backpressure every weight would get the
  // same share.
  assign cand = ns_t'(cand_index);
  assign room = 32'(out_count) + 32'(stage1_valid) + 32'(stage2_valid) < OutDepth;
  assign current_turn = current_valid_q && eligible[current_q] && funded[current_q];
  assign current_ok = current_turn && unblocked[current_q];
  assign switch_ns = room && !current_turn && cand_valid;

  always_comb begin
    logic [7:0] weight;
    weight = ns_cfg[cand].dispatch_weight;
    if (weight == '0) weight = 8'd1;
    cand_sum = deficit_q[cand] + deficit_t'(weight);
    if (cand_sum < deficit_q[cand]) cand_sum = '1;
  end

  assign cand_ok = cand_sum >= deficit_t'(head_q[cand].cost) && unblocked[cand];
  assign pop_valid = room && (current_ok || (switch_ns && cand_ok));
  assign pop_ns = current_ok ? current_q : cand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q       <= '0;
      current_valid_q <= 1'b0;
    end else if (switch_ns) begin
      current_q       <= cand;
      current_valid_q <= 1'b1;
    end
  end

  // Lists
  assign link_rd_en   = pop_valid && (count_q[pop_ns] >= count_t'(3));
  assign link_rd_addr = second_eff[pop_ns].slot;
  assign link_wr_en   = append_valid && (count_q[append_ns] != '0);

  cbg_ram_1r1w #(
      .Depth    (NumSlots),
      .Width    ($bits(link_t)),
      .OutputReg(1'b0)
  ) u_link_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (link_wr_en),
      .wr_addr(tail_q[append_ns]),
      .wr_data({append_slot, append_cost}),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_read)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pending <= 1'b0;
      link_ns      <= '0;
    end else begin
      link_pending <= link_rd_en;
      if (link_rd_en) link_ns <= pop_ns;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < int'(NumNs); n++) begin
        count_q[n]   <= '0;
        head_q[n]    <= '0;
        second_q[n]  <= '0;
        tail_q[n]    <= '0;
        deficit_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < int'(NumNs); n++) begin
        logic  add;
        logic  pop;
        link_t fresh;
        add   = append_valid && append_ns == ns_t'(n);
        pop   = pop_valid && pop_ns == ns_t'(n);
        fresh = {append_slot, append_cost};

        count_q[n] <= count_q[n] + count_t'(add) - count_t'(pop);
        if (add) tail_q[n] <= append_slot;

        if (pop) begin
          if (count_q[n] >= count_t'(2)) head_q[n] <= second_eff[n];
          else if (add) head_q[n] <= fresh;
          if (count_q[n] == count_t'(2) && add) second_q[n] <= fresh;
        end else begin
          if (count_q[n] == '0 && add) head_q[n] <= fresh;
          if (count_q[n] == count_t'(1) && add) second_q[n] <= fresh;
          else if (count_q[n] >= count_t'(2)) second_q[n] <= second_eff[n];
        end

        // Deficit
        // A holder that loses the turn while it could still pay for its head
        // lost eligibility, and it gives up the deficit. Kept, it would get
        // a quantum on top at its next turn, and a namespace whose bucket
        // runs dry every turn would save up to the counter's maximum.
        if (room && current_ok && current_q == ns_t'(n)) begin
          deficit_q[n] <= deficit_q[n] - deficit_t'(head_q[n].cost);
        end else if (switch_ns && cand == ns_t'(n)) begin
          deficit_q[n] <= cand_ok ? cand_sum - deficit_t'(head_q[n].cost) : cand_sum;
        end else if (switch_ns && current_valid_q && current_q == ns_t'(n) && funded[n]) begin
          deficit_q[n] <= '0;
        end
        if (pop && count_q[n] == count_t'(1) && !add) deficit_q[n] <= '0;
      end
    end
  end

  // Command fields by slot
  cbg_ram_1r1w #(
      .Depth    (NumSlots),
      .Width    ($bits(cmd_t)),
      .OutputReg(1'b1)
  ) u_slot_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (store_valid),
      .wr_addr(store_cmd.slot),
      .wr_data(store_cmd),
      .rd_en  (pop_valid),
      .rd_addr(head_q[pop_ns].slot),
      .rd_data(stored_cmd)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_ns    <= '0;
      stage2_valid <= 1'b0;
      stage2_ns    <= '0;
    end else begin
      stage1_valid <= pop_valid;
      if (pop_valid) stage1_ns <= pop_ns;
      stage2_valid <= stage1_valid;
      if (stage1_valid) stage2_ns <= stage1_ns;
    end
  end

  // Mode bits sampled at dispatch
  // Only the mode bits of the namespace are read here
  /* verilator lint_off UNUSEDSIGNAL */
  ns_cfg_t out_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_cfg = ns_cfg[stage2_ns];

  always_comb begin
    out_in.cmd = stored_cmd;
    out_in.cmd.ns = stage2_ns;
    out_in.cmd.domain = out_cfg.domain;
    out_in.cmd.lba_fmt = out_cfg.lba_fmt;
    out_in.cmd.dedup = out_cfg.dedup;
    out_in.cmd.verify = out_cfg.verify;
    out_in.cmd.const_time = out_cfg.const_time;
    out_in.bytes = '0;
    if (stored_cmd.kind == KindRead || stored_cmd.kind == KindWrite) begin
      out_in.bytes = (32'(stored_cmd.nlb) + 32'd1) << ((out_cfg.lba_fmt == LbaFmt4k) ? 12 : 9);
    end
  end

  cbg_fifo #(
      .payload_t(out_entry_t),
      .Depth    (OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage2_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(cmd_ready),
      .out_data (out_entry),
      .count    (out_count)
  );

  assign cmd_valid = out_valid;
  assign cmd = out_entry.cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_valid <= 1'b0;
      dispatch       <= '0;
    end else begin
      dispatch_valid <= out_valid && cmd_ready;
      dispatch.ns    <= out_entry.cmd.ns;
      dispatch.bytes <= out_entry.bytes;
    end
  end

`ifndef SYNTHESIS
  // Output handshake and credit
  assert property (@(posedge clk) disable iff (!rst_n) !stage2_valid || out_in_ready)
  else $error("dispatch output overflow");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid)
  else $error("cmd_valid dropped before cmd_ready");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> $stable(cmd))
  else $error("cmd changed before cmd_ready");
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid || count_q[pop_ns] != '0)
  else $error("pop from an empty list");
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid
                   || flight_q[pop_ns] < flight_t'(FlightLimit))
  else $error("pick beyond the limit of unseen dispatches");
  assert property (@(posedge clk) disable iff (!rst_n) !seen_valid_q[EligibleLag-2]
                   || flight_q[seen_ns_q[EligibleLag-2]] != '0)
  else $error("dispatch seen without a pick");
  assert property (@(posedge clk) disable iff (!rst_n) !link_rd_en || !link_wr_en
                   || link_rd_addr != tail_q[append_ns])
  else $error("link read and write collide");

  // Turn order and carried deficit
  logic [NumNs-1:0] holder_bit;
  logic [NumNs-1:0] after_holder;

  assign holder_bit   = current_valid_q ? {{(NumNs - 1) {1'b0}}, 1'b1} << current_q : '0;
  // Every bit above the holder's
  assign after_holder = -(holder_bit << 1);

  assert property (@(posedge clk) disable iff (!rst_n) current_valid_q |-> u_ns_rr.mask_q == after_holder)
  else $error("turn pointer not just past the holder");
  assert property (@(posedge clk) disable iff (!rst_n) switch_ns && current_valid_q
                   && (eligible & ~holder_bit) != '0 |-> cand != current_q)
  else $error("turn handed back to its holder while another namespace is eligible");
  for (genvar n = 0; n < NumNs; n++) begin : g_carry
    assert property (@(posedge clk) disable iff (!rst_n) count_q[n] == '0 |-> deficit_q[n] == '0)
    else $error("namespace %0d keeps a deficit with an empty list", n);
    assert property (@(posedge clk) disable iff (!rst_n) count_q[n] != '0 && !holder_bit[n]
                     |-> !funded[n])
    else $error("namespace %0d can pay for its head outside its turn", n);
  end
`endif

endmodule
