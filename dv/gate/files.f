// Gate-level test of the layout top. The run adds the netlist and the cell models.
+define+CBG_GATE_LEVEL
rtl/cbg_pkg.sv
rtl/cbg_regs_pkg.sv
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
-f rtl/common/macros.f
dv/gate/cbg_top_netlist.sv
dv/top/cbg_top_read_bound_check.sv
dv/top/tb_top.sv
