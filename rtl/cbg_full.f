rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/qos/qos.f
-f rtl/sq_fetch/sq_fetch.f
-f rtl/prp_dma/prp_dma.f
-f rtl/chunk_buf/chunk_buf.f
-f rtl/sha_farm/sha_farm.f
-f rtl/inflight/inflight.f
-f rtl/index/index.f
-f rtl/map_ref/map_ref.f
-f rtl/meta_cache/meta_cache.f
-f rtl/backend/backend.f
-f rtl/cq_post/cq_post.f
rtl/cbg_top.sv
