rtl/sq_fetch/cbg_sq_arb.sv
rtl/sq_fetch/cbg_sq_check.sv
rtl/sq_fetch/cbg_sq_slots.sv
rtl/sq_fetch/cbg_sq_dispatch.sv
rtl/sq_fetch/cbg_sq_handoff.sv
rtl/sq_fetch/cbg_sq_table.sv
rtl/sq_fetch/cbg_sq_cq_room.sv
rtl/sq_fetch/cbg_sq_fetch.sv
