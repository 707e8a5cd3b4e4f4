-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/front/dm_setup_delay.sv
rtl/front/dm_setup_imul.sv
rtl/front/dm_setup_edges.sv
rtl/front/dm_setup_det.sv
rtl/front/dm_setup_plane.sv
rtl/front/dm_setup_add.sv
rtl/front/dm_setup_sop.sv
rtl/front/dm_setup_cross.sv
rtl/front/dm_setup_tofloat.sv
rtl/front/dm_setup_hbeat.sv
rtl/front/dm_setup_homog.sv
rtl/front/dm_setup.sv
