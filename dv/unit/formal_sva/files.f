rtl/cbg_pkg.sv
-f rtl/common/common.f
rtl/inflight/cbg_inflight_digest.sv
rtl/map_ref/cbg_map_ring.sv
rtl/sq_fetch/cbg_sq_arb.sv
rtl/chunk_buf/cbg_chunk_buf_pool.sv
rtl/chunk_buf/cbg_chunk_buf.sv
rtl/sha_farm/cbg_sha_dispatch.sv
formal/cbg_digest_check.sv
formal/cbg_ring_model.sv
formal/cbg_ring_invariants.sv
formal/cbg_ring_held_invariants.sv
formal/cbg_arb_check.sv
formal/cbg_bank_wait_check.sv
formal/cbg_axi_mux_check.sv
formal/cbg_wait_count_check.sv
formal/cbg_sha_dispatch_check.sv
formal/cbg_sha_dispatch_invariants.sv
formal/cbg_formal_bind.sv
rtl/sq_fetch/cbg_sq_dispatch.sv
rtl/backend/cbg_backend_dispatch.sv
formal/cbg_ns_dispatch_check.sv
formal/cbg_formal_ns_bind.sv
formal/cbg_backend_dispatch_check.sv
dv/unit/formal_sva/tb_dispatch_traffic.sv
dv/unit/formal_sva/tb_formal_sva.sv
