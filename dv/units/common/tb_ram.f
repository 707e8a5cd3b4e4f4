+incdir+rtl/common
-f rtl/filelists/dm_sim_macros.f
rtl/common/dm_span_read.sv
rtl/common/dm_ram_1r1w.sv
dv/units/common/ram_harness.sv
dv/units/common/tb_ram.sv
