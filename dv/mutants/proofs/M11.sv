// The cache reads the write data of an op only when it is a client op
bind cbg_meta_cache_issue mutant_port_mask #(
    .Width($bits(s0_wdata))
) u_mask_s0_wdata (
    .read(s0_valid && s0_op.op == OpClient),
    .data(s0_wdata),
    .seen()
);
