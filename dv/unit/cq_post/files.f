rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/cq_post/cq_post.f
dv/unit/cq_post/tb_cq_post.sv
