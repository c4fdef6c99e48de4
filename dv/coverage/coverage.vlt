`verilator_config
// Testbench code carries no line or branch counters. Its cover properties
// and covergroups still count, because coverage_off leaves user coverage on.
coverage_off -file "dv/*"
