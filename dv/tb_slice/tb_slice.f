-f rtl/flow.f
rtl/dem_ram_tp_macro.v
rtl/dem_ram_tp.v
rtl/dem_sfu_ctr.v
rtl/dem_sfu_mtr_mul.v
rtl/dem_sfu_mtr.v
rtl/dem_sfu_cmd_count.v
rtl/dem_sfu_cmd_regs.v
rtl/dem_sfu_cmd.v
rtl/dem_sfu_top.v
+incdir+dv/tb
+incdir+dv/tb_sfu
dv/sva/dem_bkt_sva.sv
dv/sva/dem_cmd_axil_sva.sv
dv/sva/dem_cmd_sva.sv
dv/sva/dem_fifo_sva.sv
dv/sva/dem_hash_sva.sv
dv/sva/dem_key_sva.sv
dv/sva/dem_lrn_sva.sv
dv/sva/dem_mig_sva.sv
dv/sva/dem_ram_sp_sva.sv
dv/sva/dem_table_sva.sv
dv/sva/dem_top_sva.sv
dv/sva/dem_upd_sched_sva.sv
dv/sva/dem_upd_sva.sv
dv/sva/dem_sfu_top_sva.sv
dv/sva/dem_sfu_ctr_sva.sv
dv/sva/dem_sfu_mtr_sva.sv
dv/sva/dem_sfu_cmd_sva.sv
dv/sva/dem_ram_tp_sva.sv
dv/tb/dem_tb_pkg.sv
dv/tb/dem_tb_if.sv
dv/tb/dem_env_pkg.sv
dv/tb_sfu/dem_sfu_tb_pkg.sv
dv/tb_sfu/dem_sfu_tb_if.sv
dv/tb_sfu/dem_sfu_env_pkg.sv
dv/tb_slice/dem_slice_if.sv
dv/tb_slice/dem_slice_pkg.sv
dv/tb_slice/tb_slice.sv
