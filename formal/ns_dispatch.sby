[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top cbg_formal_ns_dispatch cbg_pkg.sv cbg_ram_1r1w.sv cbg_fifo_flop.sv cbg_fifo_ram.sv cbg_fifo.sv cbg_rr_arb.sv cbg_sq_dispatch.sv cbg_formal_reset.sv cbg_ns_dispatch_check.sv cbg_formal_ns_bind.sv cbg_formal_ns_dispatch.sv
prep -top cbg_formal_ns_dispatch
memory_map

[files]
rtl/cbg_pkg.sv
rtl/common/cbg_ram_1r1w.sv
rtl/common/cbg_fifo_flop.sv
rtl/common/cbg_fifo_ram.sv
rtl/common/cbg_fifo.sv
rtl/common/cbg_rr_arb.sv
rtl/sq_fetch/cbg_sq_dispatch.sv
formal/cbg_formal_reset.sv
formal/cbg_ns_dispatch_check.sv
formal/cbg_formal_ns_bind.sv
formal/cbg_formal_ns_dispatch.sv
