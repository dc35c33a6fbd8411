# dem_fifo at the depths of the command and completion queues (8) and of the
# event queue and learn order queue (16): level equals pushes less pops, and
# a tagged entry leaves exactly once, in order and intact. Unbounded (k-induction).
[tasks]
depth8 prove
depth16 prove
depth8_cover depth8 cover
depth16_cover depth16 cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
depth8: read_slang -G DEPTH=8 dem_fifo.v dem_fifo_formal.sv --top dem_fifo_formal
depth16: read_slang -G DEPTH=16 dem_fifo.v dem_fifo_formal.sv --top dem_fifo_formal
prep -top dem_fifo_formal

[files]
../../rtl/dem_fifo.v
dem_fifo_formal.sv
