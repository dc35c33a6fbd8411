# Progress of the update engine: an operation ends within DEM_OP_CYCLES_MAX
# busy cycles, leaving out cycles in which LOADPOLY waits for the builder.
# Unbounded (k-induction with lemmas on the sequencer and the scheduler).
# The covers reach a five-slot move and an operation near the bound; their
# traces are kept as witness files, because dumping every wire took minutes.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 100
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang -DDEM_SIZE_FORMAL -I include -I include/flow dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_mig.v dem_upd_progress_formal.sv --top dem_upd_progress_formal
cover: read_slang -DDEM_SIZE_FORMAL -DDEM_FORMAL_STEER -I include -I include/flow dem_upd_sched.v dem_upd_seq.v dem_upd_place.v dem_upd_write.v dem_upd_roles.v dem_upd_cpl.v dem_upd.v dem_mig.v dem_upd_progress_formal.sv --top dem_upd_progress_formal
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
