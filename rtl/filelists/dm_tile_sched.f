-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_tile_sched_walk.sv
rtl/back/dm_tile_sched.sv
