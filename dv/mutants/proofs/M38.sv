// The host read and write blocks take a descriptor, and the completion
// arbiter an error completion, only with its valid
bind cbg_prp_resolve mutant_port_mask #(
    .Width($bits(read_desc))
) u_mask_read_desc (
    .read(read_valid),
    .data(read_desc),
    .seen()
);

bind cbg_prp_resolve mutant_port_mask #(
    .Width($bits(write_desc))
) u_mask_write_desc (
    .read(write_valid),
    .data(write_desc),
    .seen()
);

bind cbg_prp_resolve mutant_port_mask #(
    .Width($bits(error_done))
) u_mask_error_done (
    .read(error_valid),
    .data(error_done),
    .seen()
);
