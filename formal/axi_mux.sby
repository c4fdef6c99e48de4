[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top cbg_formal_axi_mux cbg_pkg.sv cbg_fifo.sv cbg_fifo_flop.sv cbg_fifo_ram.sv cbg_ram_1r1w.sv cbg_skid.sv cbg_port_open.sv cbg_rr_arb.sv cbg_host_axi_mux.sv cbg_formal_reset.sv cbg_axi_mux_check.sv cbg_formal_axi_mux.sv
prep -top cbg_formal_axi_mux

[files]
rtl/cbg_pkg.sv
rtl/common/cbg_fifo.sv
rtl/common/cbg_fifo_flop.sv
rtl/common/cbg_fifo_ram.sv
rtl/common/cbg_ram_1r1w.sv
rtl/common/cbg_skid.sv
rtl/common/cbg_port_open.sv
rtl/common/cbg_rr_arb.sv
rtl/common/cbg_host_axi_mux.sv
formal/cbg_formal_reset.sv
formal/cbg_axi_mux_check.sv
formal/cbg_formal_axi_mux.sv
