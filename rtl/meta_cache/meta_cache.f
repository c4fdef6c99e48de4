rtl/meta_cache/cbg_meta_cache_pkg.sv
rtl/meta_cache/cbg_meta_cache_wb.sv
rtl/meta_cache/cbg_meta_cache_issue.sv
rtl/meta_cache/cbg_meta_cache_mshr.sv
rtl/meta_cache/cbg_meta_cache_compare.sv
rtl/meta_cache/cbg_meta_cache_rsp.sv
rtl/meta_cache/cbg_meta_cache.sv
