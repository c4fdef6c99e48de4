+define+CBG_RAM_MACROS
rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros.f
rtl/prp_dma/cbg_sgl_pkg.sv
rtl/prp_dma/cbg_sgl_walk_fetch.sv
rtl/prp_dma/cbg_sgl_walk.sv
dv/unit/sgl_walk/tb_sgl_walk.sv
