UNIT_TESTS += tile_buffer
tile_buffer_TOP := tb_tile_buffer
tile_buffer_FILES := -f rtl/filelists/dm_tile_buffer.f -f rtl/filelists/dm_sim_macros.f dv/units/tile_buffer/tb_tile_buffer.sv
tile_buffer_CPP :=
tile_buffer_ARGS :=
tile_buffer_SEEDS := 1 2 3
# The testbench model walks whole arrays in loops and reads only some struct fields
tile_buffer_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC
