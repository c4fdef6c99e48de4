-f rtl/cbg_full.f
dv/common/cbg_sha_dpi_pkg.sv
dv/common/cbg_sha_dpi.c
+incdir+dv/models
+incdir+dv/ref
+incdir+dv/top
dv/models/cbg_reset_if.sv
dv/models/cbg_axil_if.sv
dv/models/cbg_haxi_if.sv
dv/models/cbg_daxi_if.sv
dv/models/cbg_flash_if.sv
dv/top/cbg_top_tb_pkg.sv
dv/top/cbg_top_read_bound_check.sv
dv/top/tb_top.sv
