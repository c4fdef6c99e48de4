[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top cbg_formal_backend_dispatch cbg_pkg.sv cbg_backend_dispatch.sv cbg_formal_reset.sv cbg_wait_count_check.sv cbg_backend_dispatch_check.sv cbg_formal_backend_dispatch.sv
prep -top cbg_formal_backend_dispatch

[files]
rtl/cbg_pkg.sv
rtl/backend/cbg_backend_dispatch.sv
formal/cbg_formal_reset.sv
formal/cbg_wait_count_check.sv
formal/cbg_backend_dispatch_check.sv
formal/cbg_formal_backend_dispatch.sv
