+incdir+rtl/include
rtl/dem_ram_sp.v
rtl/dem_ram_tp.v
rtl/dem_sfu_mtr_mul.v
rtl/dem_sfu_mtr.v
dv/sva/dem_ram_sp_sva.sv
dv/sva/dem_ram_tp_sva.sv
dv/sva/dem_sfu_mtr_sva.sv
dv/tb_sfu_mtr/tb_sfu_mtr.sv
