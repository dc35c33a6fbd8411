# Stateful stage command unit: a due REFRESH takes the first idle input cycle
# and an issued operation the first with no REFRESH due; a REFRESH is dropped
# only after P cycles without an idle input cycle; with an idle input cycle in
# every P cycles nothing is dropped and every meter is refreshed within
# (M + 1) x P - 1 cycles. Unbounded (k-induction).
[tasks]
prove
supply
supply_cover

[options]
prove: mode prove
prove: depth 6
supply: mode prove
supply: depth 6
supply_cover: mode cover
supply_cover: depth 56

[engines]
smtbmc yices

[script]
prove: read_slang -DDEM_SIZE_FORMAL -DSFU_FORMAL_PROGRESS -I include dem_fifo.v dem_cmd_axil.v dem_sfu_cmd_count.v dem_sfu_cmd_regs.v dem_sfu_cmd.v dem_sfu_cmd_unit_formal.sv --top dem_sfu_cmd_unit_formal
supply: read_slang -DDEM_SIZE_FORMAL -DSFU_FORMAL_PROGRESS -DSFU_FORMAL_SUPPLY -I include dem_fifo.v dem_cmd_axil.v dem_sfu_cmd_count.v dem_sfu_cmd_regs.v dem_sfu_cmd.v dem_sfu_cmd_unit_formal.sv --top dem_sfu_cmd_unit_formal
supply_cover: read_slang -DDEM_SIZE_FORMAL -DSFU_FORMAL_PROGRESS -DSFU_FORMAL_SUPPLY -I include dem_fifo.v dem_cmd_axil.v dem_sfu_cmd_count.v dem_sfu_cmd_regs.v dem_sfu_cmd.v dem_sfu_cmd_unit_formal.sv --top dem_sfu_cmd_unit_formal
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
