-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/front/dm_pa_pkg.sv
rtl/front/dm_pa_delay.sv
rtl/front/dm_pa_snap.sv
rtl/front/dm_pa_triple.sv
rtl/front/dm_pa_xform.sv
rtl/front/dm_pa_assemble.sv
rtl/front/dm_setup_delay.sv
rtl/front/dm_setup_sop.sv
rtl/front/dm_setup_cross.sv
rtl/front/dm_pa_classify.sv
rtl/front/dm_pa.sv
