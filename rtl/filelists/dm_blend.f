-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/back/dm_blend_unorm.sv
rtl/back/dm_blend_half.sv
rtl/back/dm_blend.sv
