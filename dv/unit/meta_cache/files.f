rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/meta_cache/meta_cache.f
dv/unit/meta_cache/tb_meta_cache.sv
