UNIT_TESTS += blend
blend_TOP := tb_blend
blend_FILES := -f rtl/filelists/dm_blend.f rtl/back/dm_tile_buffer_bank.sv rtl/back/dm_tile_buffer.sv -f rtl/filelists/dm_sim_macros.f dv/units/blend/tb_blend.sv
blend_CPP := dv/units/blend/blend_model.cpp
blend_ARGS :=
blend_SEEDS := 1 2 3
# The testbench reads only some fields of the structs it builds, sizes DPI arguments loosely and
# samples the reset it drives on the clock
blend_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-SYNCASYNCNET
