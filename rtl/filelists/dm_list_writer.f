-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/front/dm_lw_pkg.sv
rtl/front/dm_lw_issue.sv
rtl/front/dm_lw_table.sv
rtl/front/dm_lw_hits.sv
rtl/front/dm_lw_combine.sv
rtl/front/dm_lw_records.sv
rtl/front/dm_lw_dump.sv
rtl/front/dm_lw_out.sv
rtl/front/dm_list_writer.sv
