// Needs rtl/cbg_pkg.sv and rtl/common/common.f ahead of this list
rtl/sha_farm/cbg_sha_dispatch.sv
rtl/lz4/cbg_lz4_pkg.sv
rtl/lz4/cbg_lz4_copy.sv
rtl/lz4/cbg_lz4_match.sv
rtl/lz4/cbg_lz4_writer.sv
rtl/lz4/cbg_lz4_engine.sv
rtl/lz4/cbg_lz4.sv
