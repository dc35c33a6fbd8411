-f rtl/sfu.f
+incdir+dv/tb_sfu
dv/sva/dem_sfu_top_sva.sv
dv/sva/dem_sfu_ctr_sva.sv
dv/sva/dem_sfu_mtr_sva.sv
dv/sva/dem_sfu_cmd_sva.sv
dv/sva/dem_ram_tp_sva.sv
dv/sva/dem_fifo_sva.sv
dv/sva/dem_cmd_axil_sva.sv
dv/sva/dem_ram_sp_sva.sv
dv/tb_sfu/dem_sfu_tb_pkg.sv
dv/tb_sfu/dem_sfu_tb_if.sv
dv/tb_sfu/dem_sfu_env_pkg.sv
dv/tb_sfu/tb_sfu.sv
