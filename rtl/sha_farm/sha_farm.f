// Needs rtl/cbg_pkg.sv and rtl/common/common.f ahead of this list
rtl/sha_farm/cbg_sha_pkg.sv
rtl/sha_farm/cbg_sha_round.sv
rtl/sha_farm/cbg_sha_engine.sv
rtl/sha_farm/cbg_sha_dispatch.sv
rtl/sha_farm/cbg_sha_farm.sv
