+define+CBG_RAM_MACROS
rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/sq_fetch/sq_fetch.f
dv/unit/sq_fetch/tb_sq_fetch.sv
dv/unit/sq_fetch_sgl/tb_sq_fetch_sgl.sv
