+incdir+dv/models
rtl/cbg_pkg.sv
-f rtl/common/common.f
rtl/prp_dma/cbg_sgl_pkg.sv
rtl/prp_dma/cbg_sgl_host_write.sv
rtl/prp_dma/cbg_prp_write_merge.sv
dv/unit/sgl_write/tb_sgl_write.sv
