`verilator_config

// Assertions sample rst_n in their disable iff, which Verilator reads as a
// synchronous use of an asynchronous reset. Only the reset nets are waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
