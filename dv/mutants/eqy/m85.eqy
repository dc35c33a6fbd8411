# m85: padding of the elapsed time in dem_sfu_mtr_mul

# pad_time keeps the low TIME_PAD_BITS of its wide value, and every timestamp
# width of the stage (32 bits at full and layout size, 16 at the narrow size,
# 8 at the formal size) is a whole number of 8-bit chunks, so the padding
# above the value is cut off whatever its bits. The multiplier is proved on
# its own, because the function is its only change and its ports do not move.

[gold]
script sizes/size.ys
read_verilog -I gold/rtl/include gold/rtl/dem_sfu_mtr_mul.v
prep -top dem_sfu_mtr_mul

[gate]
script sizes/size.ys
read_verilog -I gate/rtl/include gate/rtl/dem_sfu_mtr_mul.v
prep -top dem_sfu_mtr_mul

[strategy sat]
use sat
depth 5
