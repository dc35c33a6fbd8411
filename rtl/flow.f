+incdir+rtl/include
+incdir+rtl/include/flow
rtl/dem_reset_sync.v
rtl/dem_ram_macro.v
rtl/dem_ram_sp.v
rtl/dem_fifo.v
rtl/dem_hash_engine.v
rtl/dem_hash_builder.v
rtl/dem_hash.v
rtl/dem_bkt.v
rtl/dem_key_stash.v
rtl/dem_key.v
rtl/dem_upd_sched.v
rtl/dem_upd_place.v
rtl/dem_upd_write.v
rtl/dem_upd_roles.v
rtl/dem_upd_cpl.v
rtl/dem_upd_seq.v
rtl/dem_upd.v
rtl/dem_cmd_axil.v
rtl/dem_cmd_regs.v
rtl/dem_cmd.v
rtl/dem_mig.v
rtl/dem_lrn_cam.v
rtl/dem_lrn.v
rtl/dem_top.v
