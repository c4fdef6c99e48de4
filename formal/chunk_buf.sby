[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top cbg_formal_chunk_buf cbg_pkg.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_64x64.sv cbg_ram_sp.sv cbg_ram_1r1w.sv cbg_fifo.sv cbg_fifo_flop.sv cbg_fifo_ram.sv cbg_port_open.sv cbg_rr_arb.sv cbg_chunk_buf_pool.sv cbg_chunk_buf.sv cbg_formal_reset.sv cbg_bank_wait_check.sv cbg_formal_chunk_buf.sv
prep -top cbg_formal_chunk_buf

[files]
rtl/cbg_pkg.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/cbg_ram_sp.sv
rtl/common/cbg_ram_1r1w.sv
rtl/common/cbg_fifo.sv
rtl/common/cbg_fifo_flop.sv
rtl/common/cbg_fifo_ram.sv
rtl/common/cbg_port_open.sv
rtl/common/cbg_rr_arb.sv
rtl/chunk_buf/cbg_chunk_buf_pool.sv
rtl/chunk_buf/cbg_chunk_buf.sv
formal/cbg_formal_reset.sv
formal/cbg_bank_wait_check.sv
formal/cbg_formal_chunk_buf.sv
