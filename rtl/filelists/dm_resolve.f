-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_resolve_pkg.sv
rtl/back/dm_resolve_lines.sv
rtl/back/dm_resolve_half.sv
rtl/back/dm_resolve_load.sv
rtl/back/dm_resolve_order.sv
rtl/back/dm_resolve_store.sv
rtl/back/dm_resolve_stream.sv
rtl/back/dm_resolve_read.sv
rtl/back/dm_resolve.sv
