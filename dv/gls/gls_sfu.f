+incdir+rtl/include
+incdir+dv/tb_sfu
+define+DEM_SIZE_LAYOUT
dv/gls/dem_gls_sfu_known.sv
dv/tb_sfu/dem_sfu_tb_pkg.sv
dv/tb_sfu/dem_sfu_tb_if.sv
dv/tb_sfu/dem_sfu_env_pkg.sv
dv/tb_sfu/tb_sfu.sv
