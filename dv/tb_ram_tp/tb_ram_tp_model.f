rtl/dem_ram_tp.v
dv/sva/dem_ram_tp_sva.sv
dv/tb_ram_tp/tb_ram_tp.sv
