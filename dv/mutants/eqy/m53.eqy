# m53: slot bits of the key bank address in dem_upd_write's last branch

# That branch serves every way that is neither the write target nor the
# evicted way. The key and action write enables of such a way are loaded low
# in the same cycle as its address, and a bank takes the address only while
# its write enable is high, so the slot bits are never used. The proof needs
# the writer and the banks together: dem_upd_key.v joins dem_upd and dem_key
# as the top level does, with the address inside, because dem_key is its
# only reader there. The bank RAMs and the stash are black boxes, so every
# port of theirs must match in the two copies, which also keeps the full
# size within reach.
#
# The address and enable registers and the enables' fanout are left
# unmatched, and the bank write selects are sticky, so that the address
# muxes, both sets of registers and their loads sit in one partition. The
# enable registers start from their reset value, the address registers from
# any value in each copy. PDR proves that partition. The sat strategy is kept
# off it because the gate's address registers have no initial value, and with
# them its base case has no model at all, so it would pass without checking
# anything. The bits of each net are proved together, because bit by bit the
# partition step at full size ran for minutes, where it now takes seconds.

[gold]
read_verilog -I sizes -I gold/rtl/include gold/rtl/dem_upd_sched.v gold/rtl/dem_upd_place.v gold/rtl/dem_upd_write.v gold/rtl/dem_upd_roles.v gold/rtl/dem_upd_cpl.v gold/rtl/dem_upd_seq.v gold/rtl/dem_upd.v gold/rtl/dem_key.v dem_upd_key.v
read_verilog -lib -I sizes -I gold/rtl/include gold/rtl/dem_ram_sp.v gold/rtl/dem_key_stash.v
prep -top dem_upd_key
setattr -mod -set keep_hierarchy 1 dem_upd_sched dem_upd_place dem_upd_roles dem_upd_cpl dem_upd_seq
flatten
hierarchy -top dem_upd_key
opt_clean
setattr -set init 5'b00000 dem_upd_key/u_upd.u_write.upd_key_enable dem_upd_key/u_upd.u_write.upd_act_enable

[gate]
read_verilog -I sizes -I gate/rtl/include gate/rtl/dem_upd_sched.v gate/rtl/dem_upd_place.v gate/rtl/dem_upd_write.v gate/rtl/dem_upd_roles.v gate/rtl/dem_upd_cpl.v gate/rtl/dem_upd_seq.v gate/rtl/dem_upd.v gate/rtl/dem_key.v dem_upd_key.v
read_verilog -lib -I sizes -I gate/rtl/include gate/rtl/dem_ram_sp.v gate/rtl/dem_key_stash.v
prep -top dem_upd_key
setattr -mod -set keep_hierarchy 1 dem_upd_sched dem_upd_place dem_upd_roles dem_upd_cpl dem_upd_seq
flatten
hierarchy -top dem_upd_key
opt_clean
setattr -set init 5'b00000 dem_upd_key/u_upd.u_write.upd_key_enable dem_upd_key/u_upd.u_write.upd_act_enable

[match dem_upd_key]
gold-nomatch *upd_kb_addr
gold-nomatch *upd_key_enable
gold-nomatch *upd_act_enable
gold-nomatch *upd_key_we
gold-nomatch *upd_act_we

[collect *]
join *

[partition dem_upd_key]
sticky u_key.key_key_write_d,u_key.key_act_write_d
name bank_address u_key.key_key_write_d,u_key.key_act_write_d

[strategy sat]
use sat
depth 5
noapply dem_upd_key.bank_address

[strategy pdr]
use sby
engine abc pdr
apply dem_upd_key.bank_address
