[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -G NumTags=3 -G KeyW=1 --top cbg_formal_digest cbg_pkg.sv cbg_rr_arb.sv cbg_inflight_digest.sv cbg_formal_reset.sv cbg_digest_check.sv cbg_formal_digest.sv
prep -top cbg_formal_digest

[files]
rtl/cbg_pkg.sv
rtl/common/cbg_rr_arb.sv
rtl/inflight/cbg_inflight_digest.sv
formal/cbg_formal_reset.sv
formal/cbg_digest_check.sv
formal/cbg_formal_digest.sv
