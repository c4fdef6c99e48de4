rtl/inflight/cbg_inflight_tags.sv
rtl/inflight/cbg_inflight_digest.sv
rtl/inflight/cbg_inflight_hazard.sv
rtl/inflight/cbg_inflight.sv
