+incdir+rtl/common
rtl/common/dm_fp32_add.sv
rtl/common/dm_fp32_mul.sv
rtl/common/dm_fp32_recip.sv
dv/units/common/fp_harness.sv
dv/units/common/tb_fp32.sv
