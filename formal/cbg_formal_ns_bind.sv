// Wait check attached to the namespace dispatcher, which sees its picks
bind cbg_sq_dispatch cbg_ns_dispatch_check #(
    .NumNs    (NumNs),
    .NumSlots (NumSlots),
    .CostWidth(CostWidth)
) u_wait_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .ns_cfg      (ns_cfg),
    .append_valid(append_valid),
    .append_ns   (append_ns),
    .append_slot (append_slot),
    .append_cost (append_cost),
    .ns_eligible (ns_eligible),
    .cmd_ns_ready(cmd_ns_ready),
    .pick_valid  (pop_valid),
    .pick_ns     (pop_ns),
    .pick_slot   (head_q[pop_ns].slot)
);
