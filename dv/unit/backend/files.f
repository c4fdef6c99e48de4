rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/backend/backend.f
dv/unit/backend/tb_backend.sv
