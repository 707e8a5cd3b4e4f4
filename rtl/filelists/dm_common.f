+incdir+rtl/common
rtl/common/dm_tbr_pkg.sv
rtl/common/dm_rst_sync.sv
rtl/common/dm_fifo.sv
rtl/common/dm_skid.sv
rtl/common/dm_span_read.sv
rtl/common/dm_ram_1r1w.sv
rtl/common/dm_fifo_ram.sv
rtl/common/dm_rr_arb.sv
rtl/common/dm_row_add.sv
rtl/common/dm_fp32_add.sv
rtl/common/dm_fp32_mul.sv
rtl/common/dm_fp32_recip.sv
