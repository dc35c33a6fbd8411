# Reach check of the spare scenario: a move lands in the spare at cycle 125,
# a lookup of the key accepted before it hits at cycle 126, the roles swap at
# cycle 193, and a lookup of the moved key accepted before the swap hits at
# cycle 195. Covers are searched from step 100 (move) and 180 (swap) only.
# Run by make formal-long, 9 min (132 s and 435 s).

[tasks]
move
swap

[options]
mode cover
move: depth 140
move: skip 100
swap: depth 215
swap: skip 180

[engines]
smtbmc --nopresat yices

[script]
move: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_SPARE -DDEM_FORMAL_KEY_COUNT=2 -DDEM_FORMAL_EVENTS --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
swap: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_SPARE -DDEM_FORMAL_KEY_COUNT=2 -DDEM_FORMAL_EVENTS -DDEM_FORMAL_EVENTS_SWAP --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
prep -top dem_table_formal
memory_map
opt_clean

[files]
dem_formal.vh
../../rtl/include/flow/dem_build.vh
../../rtl/include/dem_defs.vh
../../rtl/include/dem_axil.vh
../../rtl/dem_reset_sync.v
../../rtl/dem_ram_sp.v
../../rtl/dem_fifo.v
dem_hash_formal.v
../../rtl/dem_bkt.v
../../rtl/dem_key_stash.v
../../rtl/dem_key.v
../../rtl/dem_upd_sched.v
../../rtl/dem_upd_seq.v
../../rtl/dem_upd_place.v
../../rtl/dem_upd_write.v
../../rtl/dem_upd_roles.v
../../rtl/dem_upd_cpl.v
../../rtl/dem_upd.v
dem_cmd_formal.v
../../rtl/dem_mig.v
../../rtl/dem_top.v
dem_table_formal.sv
