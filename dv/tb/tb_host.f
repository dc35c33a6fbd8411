-f rtl/host.f
+incdir+dv/tb
+define+DEM_TB_NO_LEARN
dv/sva/dem_bkt_sva.sv
dv/sva/dem_cmd_axil_sva.sv
dv/sva/dem_cmd_sva.sv
dv/sva/dem_fifo_sva.sv
dv/sva/dem_hash_sva.sv
dv/sva/dem_key_sva.sv
dv/sva/dem_mig_sva.sv
dv/sva/dem_ram_sp_sva.sv
dv/sva/dem_table_sva.sv
dv/sva/dem_top_sva.sv
dv/sva/dem_upd_sched_sva.sv
dv/sva/dem_upd_sva.sv
dv/tb/dem_tb_pkg.sv
dv/tb/dem_tb_if.sv
dv/tb/dem_env_pkg.sv
dv/tb/tb.sv
