# m87: length of a slot without a packet in dem_sfu_top

# The length register takes the fault only in slots that carry no packet. In
# the counter pipeline the length reaches only the byte add, which is
# selected for ADD alone, and ADD is issued only for a packet. In the meter
# pipeline it reaches the need and its differences, which decide the debit
# and the color, and both are used only when the slot is metered, which
# takes a packet. The proof needs the top and both pipelines; the command
# unit, the reset synchronizer and the RAM wrappers are black boxes, so every
# port of theirs must match.
#
# The length, everything computed from it, and the operation codes and the
# metered and debit flags that gate it, from the input mux to the loop, are
# left unmatched, so that each length path sits in one partition with the
# operation of its slot. The flags start from their value after a reset in
# each copy. The length registers have no reset and start from any value in
# each copy, because a slot with no operation ignores them.

[gold]
script sizes/size.ys
read_verilog -I gold/rtl/include gold/rtl/dem_sfu_top.v gold/rtl/dem_sfu_ctr.v gold/rtl/dem_sfu_mtr.v gold/rtl/dem_sfu_mtr_mul.v
read_verilog -lib -I gold/rtl/include gold/rtl/dem_reset_sync.v gold/rtl/dem_sfu_cmd.v gold/rtl/dem_ram_sp.v gold/rtl/dem_ram_tp.v
prep -top dem_sfu_top
flatten
opt_clean
setattr -set init 3'b000 w:ctr_op_a w:mtr_op_a w:u_ctr.ctr_op_stage* w:u_mtr.mtr_op_*
setattr -set init 1'b0 w:u_ctr.ctr_add_l w:u_mtr.mtr_metered_l w:u_mtr.mtr_debit_c_ok_l w:u_mtr.mtr_debit_p_ok_l

[gate]
script sizes/size.ys
read_verilog -I gate/rtl/include gate/rtl/dem_sfu_top.v gate/rtl/dem_sfu_ctr.v gate/rtl/dem_sfu_mtr.v gate/rtl/dem_sfu_mtr_mul.v
read_verilog -lib -I gate/rtl/include gate/rtl/dem_reset_sync.v gate/rtl/dem_sfu_cmd.v gate/rtl/dem_ram_sp.v gate/rtl/dem_ram_tp.v
prep -top dem_sfu_top
flatten
opt_clean
setattr -set init 3'b000 w:ctr_op_a w:mtr_op_a w:u_ctr.ctr_op_stage* w:u_mtr.mtr_op_*
setattr -set init 1'b0 w:u_ctr.ctr_add_l w:u_mtr.mtr_metered_l w:u_mtr.mtr_debit_c_ok_l w:u_mtr.mtr_debit_p_ok_l

[match dem_sfu_top]
gold-nomatch *top_length_a
gold-nomatch *top_ctr_op_in
gold-nomatch *top_mtr_op_in
gold-nomatch *ctr_op_a
gold-nomatch *mtr_op_a
gold-nomatch *ctr_op_stage*
gold-nomatch *ctr_op_m3
gold-nomatch *ctr_add_l
gold-nomatch *ctr_length_*
gold-nomatch *ctr_bytes_low_l
gold-nomatch *ctr_sum_l
gold-nomatch *mtr_length_*
gold-nomatch *mtr_op_*
gold-nomatch *mtr_metered_m3
gold-nomatch *mtr_metered_l
gold-nomatch *mtr_debit_*
gold-nomatch *mtr_need_m3
gold-nomatch *mul_need_m3
gold-nomatch *less_need*
gold-nomatch *burst_short*
gold-nomatch *mtr_left_*
gold-nomatch *mtr_deficit_*
gold-nomatch *mtr_short_*
gold-nomatch *mtr_red_l
gold-nomatch *mtr_yellow_l
gold-nomatch *mtr_color_next_l
gold-nomatch *mtr_pick_*
gold-nomatch *mtr_tc_next_l
gold-nomatch *mtr_tp_next_l
gold-nomatch *mtr_loop_next_l

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
