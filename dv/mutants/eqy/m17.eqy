# m17: default of upd_evict_bucket in dem_upd

# The default is only used if the sequencer's upd_victim_way holds a way of
# DEM_WAYS or more, which it never does. In both copies the sequencer is
# flattened into dem_upd, so that the register, the victim pick that loads
# it and the select that reads it sit in one module; the other blocks stay
# modules of their own, which keeps the partitioning short. Both copies start
# the register from its reset value, and its partition keeps the victim
# pick, so the PDR engine can prove that the register stays in range.

[gold]
read_verilog -I sizes -I gold/rtl/include gold/rtl/dem_upd_sched.v gold/rtl/dem_upd_place.v gold/rtl/dem_upd_write.v gold/rtl/dem_upd_roles.v gold/rtl/dem_upd_cpl.v gold/rtl/dem_upd_seq.v gold/rtl/dem_upd.v
prep -top dem_upd
setattr -mod -set keep_hierarchy 1 dem_upd_sched dem_upd_place dem_upd_write dem_upd_roles dem_upd_cpl
flatten
hierarchy -top dem_upd
opt_clean
setattr -set init 3'b000 dem_upd/u_seq.upd_victim_way

[gate]
read_verilog -I sizes -I gate/rtl/include gate/rtl/dem_upd_sched.v gate/rtl/dem_upd_place.v gate/rtl/dem_upd_write.v gate/rtl/dem_upd_roles.v gate/rtl/dem_upd_cpl.v gate/rtl/dem_upd_seq.v gate/rtl/dem_upd.v
prep -top dem_upd
setattr -mod -set keep_hierarchy 1 dem_upd_sched dem_upd_place dem_upd_write dem_upd_roles dem_upd_cpl
flatten
hierarchy -top dem_upd
opt_clean
setattr -set init 3'b000 dem_upd/u_seq.upd_victim_way

[partition dem_upd]
sticky *upd_victim_way,*upd_victim_way_next,*upd_victim_pick
name victim u_seq.upd_victim_way

[strategy sat]
use sat
depth 5
noapply dem_upd.victim

[strategy pdr]
use sby
engine abc pdr
apply dem_upd.victim
