// Simulation models of the ASAP7 SRAM macros that cbg_ram_sp and cbg_ram_1r1w tile onto
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
