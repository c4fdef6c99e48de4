// The namespace queues take a resolved task, and the completion arbiter an
// error completion, only with its valid
bind cbg_prp_resolve mutant_port_mask #(
    .Width($bits(task_desc))
) u_mask_task_desc (
    .read(task_valid),
    .data(task_desc),
    .seen()
);

bind cbg_prp_resolve mutant_port_mask #(
    .Width($bits(error_done))
) u_mask_error_done (
    .read(error_valid),
    .data(error_done),
    .seen()
);
