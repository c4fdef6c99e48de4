rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/chunk_buf/chunk_buf.f
-f rtl/prp_dma/prp_dma.f
dv/unit/prp_dma/tb_prp_dma.sv
dv/unit/prp_dma_sgl/tb_prp_dma_sgl.sv
