-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_interp_edge.sv
rtl/back/dm_interp_depth.sv
rtl/back/dm_interp.sv
