`verilator_config

// Assertions sample rst_n in their disable iff, which Verilator reads as a
// synchronous use of an asynchronous reset. Only the reset nets are waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The layout configuration is read only by the layout top, so a lint run of
// the full top sees it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cbg_pkg.sv" -match "*'CbgCfgLayout'*"

// The LZ4 farm is not in either top yet, so a lint run of the tops sees its
// result limit unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cbg_pkg.sv" -match "*'Lz4MaxBytes'*"
