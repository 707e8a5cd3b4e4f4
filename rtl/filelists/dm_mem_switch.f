-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/mem/dm_ms_slots.sv
rtl/mem/dm_ms_sched.sv
rtl/mem/dm_ms_route.sv
rtl/mem/dm_mem_switch.sv
