+define+CBG_RAM_MACROS
rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_skid_check.sv
dv/unit/common/tb_arb_check.sv
dv/unit/common/tb_ram_check.sv
formal/cbg_axi_mux_check.sv
dv/unit/common/tb_axi_mux_check.sv
dv/unit/common/tb_common.sv
