-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_raster_pkg.sv
rtl/back/dm_raster_walk.sv
rtl/back/dm_raster_cover.sv
rtl/back/dm_raster_group.sv
rtl/back/dm_raster.sv
