UNIT_TESTS += depth
depth_TOP := tb_depth
depth_FILES := -f rtl/filelists/dm_depth.f rtl/back/dm_tile_buffer_bank.sv rtl/back/dm_tile_buffer.sv -f rtl/filelists/dm_sim_macros.f dv/units/depth/tb_depth.sv
depth_CPP := dv/units/depth/depth_model.cpp
depth_ARGS :=
depth_SEEDS := 1 2 3
# The testbench reads only some fields of the structs it builds, sizes DPI arguments loosely and
# samples the reset it drives on the clock
depth_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-SYNCASYNCNET
depth_TIMEOUT := 120
