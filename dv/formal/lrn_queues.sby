# Learn unit: allocation order and event queue against a free update engine.
# Every outcome finds its reserved event entry, the order queue never
# overflows, one insert at a time, and every pending key is queued or in
# flight. Unbounded (k-induction).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -I include -I include/flow dem_fifo.v dem_lrn_cam.v dem_lrn.v dem_lrn_queues_formal.sv --top dem_lrn_queues_formal
prep -top dem_lrn_queues_formal

[files]
include/dem_defs.vh ../../rtl/include/dem_defs.vh
include/dem_axil.vh ../../rtl/include/dem_axil.vh
include/flow/dem_build.vh ../../rtl/include/flow/dem_build.vh
../../rtl/dem_fifo.v
../../rtl/dem_lrn_cam.v
../../rtl/dem_lrn.v
dem_lrn_queues_formal.sv
