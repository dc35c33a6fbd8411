+incdir+dv/tb_sfu
dv/tb_sfu/dem_sfu_tb_pkg.sv
dv/tb_sfu/dem_sfu_model_selftest.sv
