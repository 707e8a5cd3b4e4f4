-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_tile_buffer_bank.sv
rtl/back/dm_tile_buffer.sv
