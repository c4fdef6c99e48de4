// Random traffic for the namespace dispatcher and the back-end scheduler
module tb_dispatch_traffic
  import cbg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ns_enable,
    input  logic backend_enable,
    output int   ns_picks,
    output int   ns_longest_wait,
    output int   backend_picks,
    output int   backend_longest_wait
);

  function automatic int pick(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Namespace dispatcher at the proof's size
  // ---------------------------------------------------------------------------

  localparam int unsigned DispatchNs = 2;
  localparam int unsigned DispatchSlots = 4;
  localparam int unsigned DispatchCostW = 1;

  ns_cfg_t                       dispatch_cfg   [DispatchNs];
  logic                          store_valid;
  cmd_t                          store_cmd;
  logic                          append_valid;
  ns_t                           append_ns;
  slot_t                         append_slot;
  logic      [DispatchCostW-1:0] append_cost;
  logic      [   DispatchNs-1:0] ns_eligible;
  logic      [   DispatchNs-1:0] cmd_ns_ready;
  logic                          cmd_valid;
  logic                          cmd_ready;
  cmd_t                          cmd;
  logic                          dispatch_valid;
  dispatch_t                     dispatch;
  logic      [DispatchSlots-1:0] slot_used;

  cbg_sq_dispatch #(
      .NumNs    (DispatchNs),
      .NumSlots (DispatchSlots),
      .CostWidth(DispatchCostW)
  ) u_ns_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (dispatch_cfg),
      .store_valid   (store_valid),
      .store_cmd     (store_cmd),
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

  // Eligibility is held or flickers in phases, so that turns also end through
  // lost eligibility with deficit left
  int eligible_phase;
  logic [DispatchNs-1:0] flicker;

  initial begin
    for (int ns = 0; ns < int'(DispatchNs); ns++) dispatch_cfg[ns] = '0;
    store_valid = 1'b0;
    store_cmd = '0;
    append_valid = 1'b0;
    append_ns = '0;
    append_slot = '0;
    append_cost = '0;
    ns_eligible = '0;
    cmd_ns_ready = '0;
    cmd_ready = 1'b0;
    slot_used = '0;
    eligible_phase = 0;
    ns_picks = 0;
    ns_longest_wait = 0;

    // Random weights only for this test, so that the others keep their
    // random sequences. Namespace 0 gets a weight of 3, so that namespace 1
    // can wait three picks and a turn can end with deficit left. Weights
    // stay below 4 because the deficit counter is two bits wide at this
    // cost width.
    #1;
    if (ns_enable) begin
      dispatch_cfg[0].dispatch_weight = 8'd3;
      dispatch_cfg[1].dispatch_weight = 8'(pick(4));
    end
  end

  // Slots are taken at append and come back when the command leaves
  always @(posedge clk) begin
    if (rst_n && ns_enable) begin
      if (cmd_valid && cmd_ready) slot_used[cmd.slot[1:0]] = 1'b0;
      if (append_valid) slot_used[append_slot[1:0]] = 1'b1;
      if (u_ns_dispatch.pop_valid) ns_picks++;
      for (int ns = 0; ns < int'(DispatchNs); ns++) begin
        if (int'(u_ns_dispatch.u_wait_check.ns_wait[ns]) > ns_longest_wait) begin
          ns_longest_wait = int'(u_ns_dispatch.u_wait_check.ns_wait[ns]);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && ns_enable) begin
      int slot;
      store_valid = 1'b0;
      append_valid = 1'b0;
      slot = pick(int'(DispatchSlots));
      if (!slot_used[slot] && pick(3) != 0) begin
        append_valid = 1'b1;
        append_ns = ns_t'(pick(3) == 0);
        append_slot = slot_t'(slot);
        append_cost = 1'b1;
        store_valid = 1'b1;
        store_cmd = '0;
        store_cmd.slot = slot_t'(slot);
        store_cmd.kind = KindWrite;
      end
      if (eligible_phase == 0) begin
        eligible_phase = 1 + pick(40);
        for (int ns = 0; ns < int'(DispatchNs); ns++) begin
          ns_eligible[ns] = pick(4) != 0;
          cmd_ns_ready[ns] = pick(4) != 0;
          flicker[ns] = pick(2) == 0;
        end
      end else begin
        eligible_phase--;
        for (int ns = 0; ns < int'(DispatchNs); ns++) begin
          if (flicker[ns] && pick(2) == 0) ns_eligible[ns] ^= 1'b1;
        end
      end
      cmd_ready = pick(5) != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Back-end scheduler at the proof's size, with random weights and credits
  // ---------------------------------------------------------------------------

  localparam int unsigned BackendNs = 4;
  localparam int unsigned BackendDomains = 16;
  localparam int unsigned BackendContexts = 8;
  localparam int unsigned ContextW = $clog2(BackendContexts);

  ns_cfg_t                        backend_ns_cfg  [      BackendNs];
  dom_cfg_t                       backend_dom_cfg [ BackendDomains];
  logic                           push_valid;
  logic     [                1:0] push_ns;
  dom_t                           push_domain;
  logic     [       ContextW-1:0] push_context;
  logic                           queue_valid;
  logic     [       ContextW-1:0] queue_context;
  logic                           queue_take;
  logic                           release_valid;
  logic     [       ContextW-1:0] release_context;
  dom_t                           context_domain  [BackendContexts];
  logic     [BackendContexts-1:0] context_busy;
  logic     [BackendContexts-1:0] context_queued;
  logic                           take;

  assign queue_take = take && queue_valid;

  cbg_backend_dispatch #(
      .NumNs     (BackendNs),
      .NumDomains(BackendDomains),
      .Contexts  (BackendContexts)
  ) u_backend_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (backend_ns_cfg),
      .dom_cfg       (backend_dom_cfg),
      .push_valid    (push_valid),
      .push_ns       (push_ns),
      .push_domain   (push_domain),
      .push_context  (push_context),
      .queue_valid   (queue_valid),
      .queue_context (queue_context),
      .queue_take    (queue_take),
      .take_domain   (context_domain[queue_context]),
      .release_valid (release_valid),
      .release_domain(context_domain[release_context])
  );

  cbg_backend_dispatch_check #(
      .NumNs     (BackendNs),
      .NumDomains(BackendDomains),
      .Contexts  (BackendContexts),
      .WaitW     (6)
  ) u_backend_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .ns_cfg         (backend_ns_cfg),
      .dom_cfg        (backend_dom_cfg),
      .push_valid     (push_valid),
      .push_ns        (push_ns),
      .push_domain    (push_domain),
      .push_context   (push_context),
      .queue_valid    (queue_valid),
      .queue_context  (queue_context),
      .queue_take     (queue_take),
      .take_domain    (context_domain[queue_context]),
      .release_valid  (release_valid),
      .release_context(release_context),
      .release_domain (context_domain[release_context])
  );

  // Namespaces 0 and 1 in domain 0, 2 and 3 in domain 1
  initial begin
    for (int ns = 0; ns < int'(BackendNs); ns++) begin
      backend_ns_cfg[ns] = '0;
      backend_ns_cfg[ns].domain = dom_t'(ns / 2);
    end
    for (int domain = 0; domain < int'(BackendDomains); domain++) backend_dom_cfg[domain] = '0;
    push_valid = 1'b0;
    push_ns = '0;
    push_domain = '0;
    push_context = '0;
    release_valid = 1'b0;
    release_context = '0;
    take = 1'b0;
    context_busy = '0;
    context_queued = '0;
    backend_picks = 0;
    backend_longest_wait = 0;

    #1;
    if (backend_enable) begin
      for (int ns = 0; ns < int'(BackendNs); ns++) backend_ns_cfg[ns].backend_weight = 8'(pick(4));
      // Domain 0 gets a weight of 2 or more, so that domain 1 can wait
      for (int domain = 0; domain < int'(BackendDomains); domain++) begin
        backend_dom_cfg[domain].backend_weight  = 8'((domain == 0) ? 2 + pick(2) : pick(4));
        backend_dom_cfg[domain].backend_credits = 8'(pick(4));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && backend_enable) begin
      if (queue_take) begin
        context_queued[queue_context] = 1'b0;
        backend_picks++;
      end
      if (release_valid) context_busy[release_context] = 1'b0;
      if (push_valid) begin
        context_busy[push_context]   = 1'b1;
        context_queued[push_context] = 1'b1;
        context_domain[push_context] = push_domain;
      end
      for (int domain = 0; domain < 2; domain++) begin
        if (int'(u_backend_check.dom_wait[domain]) > backend_longest_wait) begin
          backend_longest_wait = int'(u_backend_check.dom_wait[domain]);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && backend_enable) begin
      int context_index;
      push_valid = 1'b0;
      release_valid = 1'b0;
      context_index = pick(int'(BackendContexts));
      if (!context_busy[context_index] && pick(2) == 0) begin
        push_valid = 1'b1;
        push_context = ContextW'(context_index);
        push_ns = 2'(pick(4) == 0 ? 3 : pick(3));
        push_domain = backend_ns_cfg[push_ns].domain;
      end
      context_index = pick(int'(BackendContexts));
      if (context_busy[context_index] && !context_queued[context_index] && pick(3) == 0) begin
        release_valid   = 1'b1;
        release_context = ContextW'(context_index);
      end
      take = pick(3) != 0;
    end
  end

endmodule
