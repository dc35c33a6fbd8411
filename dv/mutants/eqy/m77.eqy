# m77: default of top_count_in in dem_sfu_top

# The default holds only when the input slot carries no packet, so it changes
# the counted flag of operation and idle slots alone. That flag travels down
# the spine beside the slot kind and leaves the stage only in
# top_out_counted_o, ANDed with the packet kind at the write-back stage. The
# counter, meter and command units, and the reset synchronizer, are black
# boxes: the flag reaches none of them, so every port of theirs must match.
# The proof has no size of its own beyond the stage's widths, so it is run at
# each of them.
#
# The kind and counted spines are left unmatched so that both sit in one
# partition with the output flag, and PDR proves that partition and those of
# the kind at the write-back stage, which the command unit reads. Both spines
# start from their reset value in each copy, as after a reset.

[gold]
script sizes/size.ys
read_verilog -I gold/rtl/include gold/rtl/dem_sfu_top.v
read_verilog -lib -I gold/rtl/include gold/rtl/dem_reset_sync.v gold/rtl/dem_sfu_ctr.v gold/rtl/dem_sfu_mtr.v gold/rtl/dem_sfu_cmd.v
prep -top dem_sfu_top
setattr -set init 3'b000 w:top_kind_stage*
setattr -set init 1'b0 w:top_count_stage*

[gate]
script sizes/size.ys
read_verilog -I gate/rtl/include gate/rtl/dem_sfu_top.v
read_verilog -lib -I gate/rtl/include gate/rtl/dem_reset_sync.v gate/rtl/dem_sfu_ctr.v gate/rtl/dem_sfu_mtr.v gate/rtl/dem_sfu_cmd.v
prep -top dem_sfu_top
setattr -set init 3'b000 w:top_kind_stage*
setattr -set init 1'b0 w:top_count_stage*

[match dem_sfu_top]
gold-nomatch *top_count_in
gold-nomatch *top_kind_in
gold-nomatch *top_kind_stage*
gold-nomatch *top_count_stage*
gold-nomatch *top_count_w
gold-nomatch *top_packet_w

[partition dem_sfu_top]
sticky *top_kind_in,*top_kind_stage*,*top_count_stage*,*top_kind_w
name spine top_out_counted_o

[strategy sat]
use sat
depth 5
noapply dem_sfu_top.spine

[strategy pdr]
use sby
engine abc pdr
