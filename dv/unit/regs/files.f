rtl/cbg_pkg.sv
rtl/cbg_regs_pkg.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/cbg_regs_check.c
