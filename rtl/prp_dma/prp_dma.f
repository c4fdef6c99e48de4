rtl/prp_dma/cbg_sgl_pkg.sv
rtl/prp_dma/cbg_prp_dsm_move.sv
rtl/prp_dma/cbg_prp_ranges.sv
rtl/prp_dma/cbg_prp_split_lists.sv
rtl/prp_dma/cbg_prp_split_task.sv
rtl/prp_dma/cbg_prp_split.sv
rtl/prp_dma/cbg_prp_resolve.sv
rtl/prp_dma/cbg_prp_task_queue.sv
rtl/prp_dma/cbg_prp_host_read.sv
rtl/prp_dma/cbg_prp_host_write.sv
rtl/prp_dma/cbg_sgl_walk_fetch.sv
rtl/prp_dma/cbg_sgl_walk.sv
rtl/prp_dma/cbg_sgl_resolve_wait.sv
rtl/prp_dma/cbg_sgl_resolve.sv
rtl/prp_dma/cbg_sgl_host_read.sv
rtl/prp_dma/cbg_sgl_host_write.sv
rtl/prp_dma/cbg_prp_write_merge.sv
rtl/prp_dma/cbg_prp_dma_sgl.sv
rtl/prp_dma/cbg_prp_dma.sv
