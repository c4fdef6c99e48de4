+incdir+dv/common
rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/lz4/lz4.f
dv/common/cbg_lz4_dpi_pkg.sv
dv/unit/lz4/tb_lz4.sv
dv/common/cbg_lz4_dpi.c
