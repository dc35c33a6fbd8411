# Lookup ready at the top's port: after initialisation it is low at most
# once in any 16 cycles, and only while the update engine has a request
# pending. Unbounded (k-induction).
[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc yices

[script]
read_slang -DDEM_SIZE_FORMAL -f rtl/flow.f dem_top_ready_formal.sv --top dem_top_ready_formal
prep -top dem_top_ready_formal

[files]
rtl ../../rtl
dem_top_ready_formal.sv
