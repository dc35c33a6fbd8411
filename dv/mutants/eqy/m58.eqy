# m58: default of lowest_entry in dem_key_stash

# The function's loop assigns every bit of its result after the default, so
# the default never reaches an output, whatever the number of entries. The
# stash is proved on its own at the formal size, because at 32 entries of
# 320-bit keys the partition step did not finish in ten minutes.

[gold]
read_verilog -D DEM_SIZE_FORMAL -I sizes -I gold/rtl/include gold/rtl/dem_key_stash.v
prep -top dem_key_stash

[gate]
read_verilog -D DEM_SIZE_FORMAL -I sizes -I gate/rtl/include gate/rtl/dem_key_stash.v
prep -top dem_key_stash

[strategy sat]
use sat
depth 5
