rtl/cbg_regs_pkg.sv
rtl/qos/cbg_qos_bar.sv
rtl/qos/cbg_qos_buckets.sv
rtl/qos/cbg_qos_mailbox.sv
rtl/qos/cbg_qos.sv
