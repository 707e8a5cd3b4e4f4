+incdir+rtl/common
rtl/common/dm_rst_sync.sv
rtl/common/dm_rr_arb.sv
dv/units/common/arb_harness.sv
dv/units/common/tb_misc.sv
