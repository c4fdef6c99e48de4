rtl/cbg_pkg.sv
-f rtl/common/common.f
rtl/prp_dma/cbg_sgl_pkg.sv
rtl/prp_dma/cbg_sgl_host_read.sv
dv/unit/sgl_read/tb_sgl_read.sv
