[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top cbg_formal_sq_arb cbg_pkg.sv cbg_rr_arb.sv cbg_sq_arb.sv cbg_formal_reset.sv cbg_arb_check.sv cbg_formal_sq_arb.sv
prep -top cbg_formal_sq_arb

[files]
rtl/cbg_pkg.sv
rtl/common/cbg_rr_arb.sv
rtl/sq_fetch/cbg_sq_arb.sv
formal/cbg_formal_reset.sv
formal/cbg_arb_check.sv
formal/cbg_formal_sq_arb.sv
