rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/map_ref/map_ref.f
dv/unit/map_ref/tb_line_memory.sv
dv/unit/map_ref/tb_map_ref.sv
