rtl/index/cbg_index.sv
