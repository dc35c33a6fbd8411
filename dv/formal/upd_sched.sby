# Slot scheduler: lookup ready low at most once in 16 cycles after
# initialisation, and only for a pending request. Unbounded (k-induction).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -I include -I include/flow dem_upd_sched.v dem_upd_sched_formal.sv --top dem_upd_sched_formal
prep -top dem_upd_sched_formal

[files]
include/dem_defs.vh ../../rtl/include/dem_defs.vh
include/dem_axil.vh ../../rtl/include/dem_axil.vh
include/flow/dem_build.vh ../../rtl/include/flow/dem_build.vh
../../rtl/dem_upd_sched.v
dem_upd_sched_formal.sv
