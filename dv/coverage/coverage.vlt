`verilator_config

// testbench code is left out of line and branch coverage, cover points and covergroups still count
coverage_off -file "*dv/*"
