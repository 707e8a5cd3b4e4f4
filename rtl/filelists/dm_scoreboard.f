-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_scoreboard_freelist.sv
rtl/back/dm_scoreboard_order.sv
rtl/back/dm_scoreboard.sv
