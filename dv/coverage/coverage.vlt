`verilator_config

// Coverage counts the RTL only. The testbench, the bound checkers and the
// standard library are left uninstrumented, which also keeps their per-cycle
// work out of the coverage runs. Their covergroups still count.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tb_sfu/*"
coverage_off -file "*dv/sva/*"
coverage_off -file "*dv/coverage/*"
coverage_off -file "*verilated_std.sv"

// The register offset function of the AXI include file is compiled into every
// module that includes the file, and most of them never call it, so its lines
// would read as unrun there. The lines that call it are counted in their own
// modules.
coverage_off -file "*rtl/include/dem_axil.vh"
