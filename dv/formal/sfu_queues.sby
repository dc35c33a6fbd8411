# Stateful stage command unit: the command, answer and completion queues
# lose, repeat and change nothing. A freely chosen doorbell is followed to its
# completion and its pop, and the counts of every queue match the
# specification's placement rules. Unbounded (k-induction).
[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -DSFU_FORMAL_QUEUES -I include dem_fifo.v dem_cmd_axil.v dem_sfu_cmd_count.v dem_sfu_cmd_regs.v dem_sfu_cmd.v dem_sfu_cmd_unit_formal.sv --top dem_sfu_cmd_unit_formal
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
