rtl/meta_cache/cbg_meta_cache_wb.sv
rtl/meta_cache/cbg_meta_cache.sv
