+define+SYNTHESIS
rtl/dem_ram_tp.v
rtl/dem_ram_tp_macro.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
dv/sva/dem_ram_tp_sva.sv
dv/tb_ram_tp/tb_ram_tp.sv
