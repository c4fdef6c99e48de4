+define+CBG_RAM_MACROS
rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
rtl/prp_dma/cbg_sgl_pkg.sv
rtl/prp_dma/cbg_sgl_resolve_wait.sv
rtl/prp_dma/cbg_sgl_resolve.sv
dv/unit/sgl_resolve/tb_sgl_resolve.sv
