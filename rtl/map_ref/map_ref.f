rtl/map_ref/cbg_map_ring.sv
rtl/map_ref/cbg_map_ref.sv
