rtl/inflight/cbg_inflight_pkg.sv
rtl/inflight/cbg_inflight_tags.sv
rtl/inflight/cbg_inflight_digest.sv
rtl/inflight/cbg_inflight_hazard.sv
rtl/inflight/cbg_inflight_step.sv
rtl/inflight/cbg_inflight_issue.sv
rtl/inflight/cbg_inflight.sv
