# Primitive assembly
UNIT_TESTS += pa
pa_TOP := tb_pa
pa_FILES := -f rtl/filelists/dm_pa.f dv/units/pa/tb_pa.sv
pa_CPP := dv/units/pa/pa_model.cpp
pa_ARGS :=
pa_SEEDS := 1 2 3
# The testbench models sample the design's outputs from plain always blocks
pa_VFLAGS := -Wno-fatal

