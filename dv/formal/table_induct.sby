# Table invariants on the top level, unbounded: digests unique within every
# bucket, occupancy equal to the valid slots, an empty spare outside a
# migration, no key held twice and every key in its own bucket with its own
# digest, with the lemmas of the harness proved along with them. k-induction
# at depth 3 with any commands, any command keys, no lookups and reset in any
# cycle. The induction step does not close yet (see the known issues), so
# the job ends UNKNOWN after about 2 minutes.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_BUCKETS -DDEM_FORMAL_KEYS -DDEM_FORMAL_LEMMAS -DDEM_FORMAL_ANY_KEY -DDEM_FORMAL_NO_LOOKUPS --top dem_table_formal dem_reset_sync.v dem_ram_sp.v dem_fifo.v dem_hash_formal.v dem_bkt.v dem_key_stash.v dem_key.v dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_cmd_formal.v dem_mig.v dem_top.v dem_table_formal.sv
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
