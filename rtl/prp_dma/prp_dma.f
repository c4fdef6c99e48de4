rtl/prp_dma/cbg_prp_ranges.sv
rtl/prp_dma/cbg_prp_split.sv
rtl/prp_dma/cbg_prp_resolve.sv
rtl/prp_dma/cbg_prp_host_read.sv
rtl/prp_dma/cbg_prp_host_write.sv
rtl/prp_dma/cbg_prp_dma.sv
