# Lookups along the pause scenario's one fixed trace, with lookups of the
# first key free in every cycle: at most one hit, and exactly one for the
# present key, across the stash filling up, the pause at cycle 453, the
# resume at cycle 479, the move into the spare at cycle 525 and the role
# swap at cycle 577 (table_pause_reach). Bounded: BMC to depth 590 from
# reset. Run by make formal-long, 6 min (332 s).

[options]
mode bmc
depth 590

[engines]
abc bmc3

[script]
read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_PAUSE -DDEM_FORMAL_PAUSE_FIXED -DDEM_FORMAL_KEY_COUNT=7 -DDEM_FORMAL_LOOKUP --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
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
