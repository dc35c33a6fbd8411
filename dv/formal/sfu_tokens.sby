# Stateful stage: the token loop leaves each bucket at its refill clamped to
# the burst, or that less the packet's length, in unwrapped sums, so never
# above the burst and never below zero. Unbounded (k-induction). The covers
# reach a clamp at the burst, a debit to zero, each color and an MTR_SET that
# clamps or fills.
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
read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_TOKENS -I rtl/include rtl/dem_reset_sync.v rtl/dem_ram_sp.v rtl/dem_ram_tp.v rtl/dem_sfu_ctr.v rtl/dem_sfu_mtr_mul.v rtl/dem_sfu_mtr.v dem_sfu_cmd_formal.v rtl/dem_sfu_top.v dem_sfu_order_formal.sv --top dem_sfu_order_formal
prep -top dem_sfu_order_formal
memory_map
opt_clean

[files]
rtl ../../rtl
dem_sfu_cmd_formal.v
dem_sfu_order_formal.sv
