rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/qos/qos.f
dv/unit/qos/tb_qos.sv
