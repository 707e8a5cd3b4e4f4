# Shared library tests

UNIT_TESTS += common_fifo common_skid common_ram common_fp32 common_misc

common_fifo_TOP   := tb_fifo
common_fifo_FILES := -f dv/units/common/tb_fifo.f
common_fifo_CPP   :=
common_fifo_ARGS  :=
common_fifo_SEEDS := 1 2

common_skid_TOP   := tb_skid
common_skid_FILES := -f dv/units/common/tb_skid.f
common_skid_CPP   :=
common_skid_ARGS  :=
common_skid_SEEDS := 1 2

common_ram_TOP   := tb_ram
common_ram_FILES := -f dv/units/common/tb_ram.f
common_ram_CPP   :=
common_ram_ARGS  :=
common_ram_SEEDS := 1 2

# The reciprocal is also run over every significand once (about 40 s)
common_fp32_TOP   := tb_fp32
common_fp32_FILES := -f dv/units/common/tb_fp32.f
common_fp32_CPP   := dv/units/common/fp32_ref.cpp
common_fp32_ARGS  := +count=250000 +recip_sweep

common_misc_TOP   := tb_misc
common_misc_FILES := -f dv/units/common/tb_misc.f
common_misc_CPP   :=
common_misc_ARGS  :=
common_misc_SEEDS := 1 2
