# Command unit: command and completion queues against a free update engine.
# No doorbell into a full queue, room for every answer, every answer queued
# once under its command's tag. Unbounded (abc pdr).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -I include -I include/flow dem_fifo.v dem_cmd_axil.v dem_cmd_regs.v dem_cmd.v dem_cmd_queues_formal.sv --top dem_cmd_queues_formal
prep -top dem_cmd_queues_formal

[files]
include/dem_defs.vh ../../rtl/include/dem_defs.vh
include/dem_axil.vh ../../rtl/include/dem_axil.vh
include/flow/dem_build.vh ../../rtl/include/flow/dem_build.vh
../../rtl/dem_fifo.v
../../rtl/dem_cmd_axil.v
../../rtl/dem_cmd_regs.v
../../rtl/dem_cmd.v
dem_cmd_queues_formal.sv
