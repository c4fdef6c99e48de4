rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/index/index.f
dv/unit/map_ref/tb_line_memory.sv
dv/unit/index/tb_index.sv
