+incdir+rtl/include
+incdir+rtl/include/host
+incdir+dv/tb
+define+DEM_SIZE_LAYOUT
+define+DEM_TB_NETLIST
+define+DEM_TB_NO_LEARN
dv/gls/dem_gls_known.sv
dv/tb/dem_tb_pkg.sv
dv/tb/dem_tb_if.sv
dv/tb/dem_env_pkg.sv
dv/tb/tb.sv
