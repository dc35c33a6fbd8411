# Stateful stage command unit: AXI4-Lite responses held until taken, one
# response per request, SLVERR for a doorbell to a full command queue, with
# the stage's own register file behind the shared slave. Unbounded
# (k-induction).
[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -DSFU_FORMAL_AXIL -I include dem_fifo.v dem_cmd_axil.v dem_sfu_cmd_count.v dem_sfu_cmd_regs.v dem_sfu_cmd.v dem_sfu_cmd_unit_formal.sv --top dem_sfu_cmd_unit_formal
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
