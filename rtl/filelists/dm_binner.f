-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/front/dm_binner_prep.sv
rtl/front/dm_binner.sv
