# Table invariants in the spare scenario (two INSERTs, REHASH): digests
# unique, occupancy, empty spare, one copy of every key and keys in their own
# bucket, across a move that can land in the spare. Bounded: BMC to depth
# 135 from reset, past the move into the spare that lands at cycle 125
# (table_spare_reach). The role swap after it is past the depth. Run by make
# formal-long, 32 min (1,941 s).

[options]
mode bmc
depth 135

[engines]
abc bmc3

[script]
read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_SCENARIO_SPARE -DDEM_FORMAL_KEY_COUNT=2 -DDEM_FORMAL_NO_LOOKUPS -DDEM_FORMAL_BUCKETS -DDEM_FORMAL_KEYS --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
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
