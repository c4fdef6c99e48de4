rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/inflight/inflight.f
dv/unit/inflight/tb_inflight.sv
