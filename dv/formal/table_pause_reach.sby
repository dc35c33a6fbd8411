# Reach check of the pause scenario's one fixed trace: the stash is full at
# cycle 333, the walk pauses at cycle 453 and resumes at cycle 479, the move
# of the first key into the spare lands at cycle 525, a lookup of that key
# accepted before the move hits at cycle 526, and the roles swap at cycle
# 577. Each task covers one event and searches only from a few steps before
# it. Run by make formal-long, one task at a time, 17 min (1,017 s).

[tasks]
stash
pause
resume
move
lookup
swap

[options]
mode cover
stash: depth 336
stash: skip 330
pause: depth 456
pause: skip 450
resume: depth 482
resume: skip 476
move: depth 528
move: skip 522
lookup: depth 534
lookup: skip 522
swap: depth 580
swap: skip 574

[engines]
smtbmc --nopresat yices

[script]
stash: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_PAUSE -DDEM_FORMAL_PAUSE_FIXED -DDEM_FORMAL_KEY_COUNT=7 -DDEM_FORMAL_NO_LOOKUPS -DDEM_FORMAL_EVENTS -DDEM_FORMAL_PAUSE_EVENT=0 --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
pause: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_PAUSE -DDEM_FORMAL_PAUSE_FIXED -DDEM_FORMAL_KEY_COUNT=7 -DDEM_FORMAL_NO_LOOKUPS -DDEM_FORMAL_EVENTS -DDEM_FORMAL_PAUSE_EVENT=1 --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
resume: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_PAUSE -DDEM_FORMAL_PAUSE_FIXED -DDEM_FORMAL_KEY_COUNT=7 -DDEM_FORMAL_NO_LOOKUPS -DDEM_FORMAL_EVENTS -DDEM_FORMAL_PAUSE_EVENT=2 --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
move: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_PAUSE -DDEM_FORMAL_PAUSE_FIXED -DDEM_FORMAL_KEY_COUNT=7 -DDEM_FORMAL_NO_LOOKUPS -DDEM_FORMAL_EVENTS -DDEM_FORMAL_PAUSE_EVENT=3 --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
lookup: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_PAUSE -DDEM_FORMAL_PAUSE_FIXED -DDEM_FORMAL_KEY_COUNT=7 -DDEM_FORMAL_EVENTS -DDEM_FORMAL_PAUSE_EVENT=5 --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
swap: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_PAUSE -DDEM_FORMAL_PAUSE_FIXED -DDEM_FORMAL_KEY_COUNT=7 -DDEM_FORMAL_NO_LOOKUPS -DDEM_FORMAL_EVENTS -DDEM_FORMAL_PAUSE_EVENT=4 --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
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
