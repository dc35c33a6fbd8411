# Stateful stage command unit: slot requests follow the specification's rule
# exactly, so at most one in any 16 cycles and only for an injectable
# operation. Unbounded (k-induction).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -DSFU_FORMAL_SLOT -I include dem_fifo.v dem_cmd_axil.v dem_sfu_cmd_count.v dem_sfu_cmd_regs.v dem_sfu_cmd.v dem_sfu_cmd_unit_formal.sv --top dem_sfu_cmd_unit_formal
prep -top dem_sfu_cmd_unit_formal

[files]
include/dem_axil.vh ../../rtl/include/dem_axil.vh
include/dem_sfu_defs.vh ../../rtl/include/dem_sfu_defs.vh
../../rtl/dem_fifo.v
../../rtl/dem_cmd_axil.v
../../rtl/dem_sfu_cmd_count.v
../../rtl/dem_sfu_cmd_regs.v
../../rtl/dem_sfu_cmd.v
dem_sfu_cmd_unit_formal.sv
