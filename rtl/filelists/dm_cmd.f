-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/front/dm_cmd_fetch.sv
rtl/front/dm_cmd_parse.sv
rtl/front/dm_cmd_pass.sv
rtl/front/dm_cmd.sv
