+incdir+rtl/include
rtl/dem_reset_sync.v
rtl/dem_ram_macro.v
rtl/dem_ram_sp.v
rtl/dem_ram_tp_macro.v
rtl/dem_ram_tp.v
rtl/dem_fifo.v
rtl/dem_cmd_axil.v
rtl/dem_sfu_ctr.v
rtl/dem_sfu_mtr_mul.v
rtl/dem_sfu_mtr.v
rtl/dem_sfu_cmd_count.v
rtl/dem_sfu_cmd_regs.v
rtl/dem_sfu_cmd.v
rtl/dem_sfu_top.v
