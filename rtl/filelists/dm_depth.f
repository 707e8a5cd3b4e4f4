-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_depth_sum.sv
rtl/back/dm_depth_eval.sv
rtl/back/dm_depth_test.sv
rtl/back/dm_depth_hiz.sv
rtl/back/dm_depth.sv
