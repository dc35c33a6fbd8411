# Stateful stage top level: slot requests at the port follow the
# specification's rule, counted from the port's idle input cycles, and every
# idle input cycle injects the due REFRESH or else the issued operation.
# Unbounded (k-induction).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -f rtl/sfu.f dem_sfu_top_formal.sv --top dem_sfu_top_formal
prep -top dem_sfu_top_formal

[files]
rtl ../../rtl
dem_sfu_top_formal.sv
