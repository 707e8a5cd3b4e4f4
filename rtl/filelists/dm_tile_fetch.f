-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_tile_fetch_pkg.sv
rtl/back/dm_tile_fetch_list.sv
rtl/back/dm_tile_fetch_slots.sv
rtl/back/dm_tile_fetch_state.sv
rtl/back/dm_tile_fetch_out.sv
rtl/back/dm_tile_fetch_rec.sv
rtl/back/dm_tile_fetch.sv
