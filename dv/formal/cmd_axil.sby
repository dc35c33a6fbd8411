# AXI4-Lite slave of the command unit: responses held until taken, and every
# write and read performed and answered exactly once. Unbounded (k-induction).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -I include -I include/flow dem_cmd_axil.v dem_cmd_axil_formal.sv --top dem_cmd_axil_formal
prep -top dem_cmd_axil_formal

[files]
include/dem_defs.vh ../../rtl/include/dem_defs.vh
include/dem_axil.vh ../../rtl/include/dem_axil.vh
include/flow/dem_build.vh ../../rtl/include/flow/dem_build.vh
../../rtl/dem_cmd_axil.v
dem_cmd_axil_formal.sv
