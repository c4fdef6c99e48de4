[options]
mode cover
depth 36

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -G CoverBounds=1 --top cbg_formal_sha_dispatch cbg_pkg.sv cbg_ram_1r1w.sv cbg_sha_dispatch.sv cbg_formal_reset.sv cbg_wait_count_check.sv cbg_sha_dispatch_check.sv cbg_sha_dispatch_invariants.sv cbg_formal_sha_dispatch.sv
prep -top cbg_formal_sha_dispatch

[files]
rtl/cbg_pkg.sv
rtl/common/cbg_ram_1r1w.sv
rtl/sha_farm/cbg_sha_dispatch.sv
formal/cbg_formal_reset.sv
formal/cbg_wait_count_check.sv
formal/cbg_sha_dispatch_check.sv
formal/cbg_sha_dispatch_invariants.sv
formal/cbg_formal_sha_dispatch.sv
