// Needs rtl/cbg_pkg.sv ahead of this list. Macro models for gate-level runs are in rtl/common/macros.f.
rtl/common/cbg_ram_sp.sv
rtl/common/cbg_ram_1r1w.sv
rtl/common/cbg_fifo_flop.sv
rtl/common/cbg_fifo_ram.sv
rtl/common/cbg_fifo.sv
rtl/common/cbg_port_open.sv
rtl/common/cbg_skid.sv
rtl/common/cbg_rr_arb.sv
rtl/common/cbg_engine_line_read.sv
rtl/common/cbg_op_slots.sv
rtl/common/cbg_host_read_bound.sv
rtl/common/cbg_host_axi_mux.sv
