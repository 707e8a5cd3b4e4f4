-f rtl/filelists/dm_common.f
+incdir+rtl/common
rtl/mem/dm_regs.sv
