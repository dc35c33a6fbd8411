# Progress of a migration walk: a running walk moves an entry or ends within
# DEM_WALK_CYCLES_MAX cycles, assuming the operation bound and its lemmas
# that upd_progress proves on the same harness. Unbounded (k-induction).
# The covers reach a step that waits for both other sources and a walk over
# every bucket, with their traces kept as witness files.
[tasks]
prove
cover
buckets

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 80
cover: vcd off
buckets: mode cover
buckets: depth 80
buckets: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla
buckets: smtbmc bitwuzla

[script]
prove: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_WALK -I include -I include/flow dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_mig.v dem_upd_progress_formal.sv --top dem_upd_progress_formal
cover: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_STEER -DDEM_FORMAL_WALK -I include -I include/flow dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_mig.v dem_upd_progress_formal.sv --top dem_upd_progress_formal
buckets: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_STEER -DDEM_FORMAL_WALK -DDEM_FORMAL_QUIET -I include -I include/flow dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_mig.v dem_upd_progress_formal.sv --top dem_upd_progress_formal
prep -top dem_upd_progress_formal

[files]
include/dem_defs.vh ../../rtl/include/dem_defs.vh
include/dem_axil.vh ../../rtl/include/dem_axil.vh
include/flow/dem_build.vh ../../rtl/include/flow/dem_build.vh
../../rtl/dem_upd_sched.v
../../rtl/dem_upd_seq.v
../../rtl/dem_upd_place.v
../../rtl/dem_upd_write.v
../../rtl/dem_upd_roles.v
../../rtl/dem_upd_cpl.v
../../rtl/dem_upd.v
../../rtl/dem_mig.v
dem_upd_progress_formal.sv
