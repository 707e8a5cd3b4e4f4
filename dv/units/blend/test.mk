UNIT_TESTS += blend
blend_TOP := tb_blend
blend_FILES := -f rtl/filelists/dm_blend.f rtl/back/dm_tile_buffer_bank.sv rtl/back/dm_tile_buffer.sv -f rtl/filelists/dm_sim_macros.f dv/units/blend/tb_blend.sv
blend_CPP := dv/units/blend/blend_model.cpp
blend_ARGS :=
blend_SEEDS := 1 2 3
# The testbench reads only some fields of the structs it builds, sizes DPI arguments loosely and
# samples the reset it drives on the clock
blend_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-SYNCASYNCNET

# One word hammered by blended beats, checking results and the gap between beats
UNIT_TESTS += blend_word
blend_word_TOP := $(blend_TOP)
blend_word_FILES := $(blend_FILES)
blend_word_CPP := $(blend_CPP)
blend_word_ARGS := +word
blend_word_SEEDS := 1 2 3
blend_word_VFLAGS := $(blend_VFLAGS)
blend_word_SHARE := blend
