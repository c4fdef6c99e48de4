[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -G MaxEntries=5 -G RingEntries=5 -G RingBase=40 -G ValueW=2 --top cbg_formal_ring cbg_pkg.sv cbg_map_ring.sv cbg_formal_reset.sv cbg_ring_model.sv cbg_ring_invariants.sv cbg_ring_held_invariants.sv cbg_formal_bind.sv cbg_formal_ring.sv
prep -top cbg_formal_ring

[files]
rtl/cbg_pkg.sv
rtl/map_ref/cbg_map_ring.sv
formal/cbg_formal_reset.sv
formal/cbg_ring_model.sv
formal/cbg_ring_invariants.sv
formal/cbg_ring_held_invariants.sv
formal/cbg_formal_bind.sv
formal/cbg_formal_ring.sv
