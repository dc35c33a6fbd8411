# Stateful stage: the counter and meter state that every slot takes at _l
# equals a shadow stepped in slot order from the init sweep on, and so does
# the meter configuration and the elapsed time. Unbounded (k-induction with
# lemmas). The covers reach every forwarding distance and each operation
# taking forwarded state.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -I rtl/include rtl/dem_reset_sync.v rtl/dem_ram_sp.v rtl/dem_ram_tp.v rtl/dem_sfu_ctr.v rtl/dem_sfu_mtr_mul.v rtl/dem_sfu_mtr.v dem_sfu_cmd_formal.v rtl/dem_sfu_top.v dem_sfu_order_formal.sv --top dem_sfu_order_formal
prep -top dem_sfu_order_formal
memory_map
opt_clean

[files]
rtl ../../rtl
dem_sfu_cmd_formal.v
dem_sfu_order_formal.sv
