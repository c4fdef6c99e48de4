+incdir+dv/common
rtl/cbg_pkg.sv
-f rtl/common/common.f
-f rtl/sha_farm/sha_farm.f
dv/common/cbg_sha_dpi_pkg.sv
dv/unit/sha_farm/tb_sha_farm.sv
dv/common/cbg_sha_dpi.c
