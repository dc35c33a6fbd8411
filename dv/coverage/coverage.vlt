`verilator_config

// Coverage counts the RTL only. The testbench, the bound checkers and the
// standard library are left uninstrumented, which also keeps their per-cycle
// work out of the coverage runs. Their covergroups still count.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tb_sfu/*"
coverage_off -file "*dv/sva/*"
coverage_off -file "*dv/coverage/*"
coverage_off -file "*verilated_std.sv"
