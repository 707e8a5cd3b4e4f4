+incdir+rtl/common
-f rtl/filelists/dm_sim_macros.f
rtl/common/dm_fifo.sv
rtl/common/dm_skid.sv
rtl/common/dm_span_read.sv
rtl/common/dm_ram_1r1w.sv
rtl/common/dm_fifo_ram.sv
dv/units/common/stream_harness.sv
dv/units/common/tb_fifo.sv
