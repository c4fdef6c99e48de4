`verilator_config

// A unit linted on its own leaves the package's constants of every other unit
// unused. Only the package is waived.
lint_off -rule UNUSEDPARAM -file "*rtl/cbg_pkg.sv"
