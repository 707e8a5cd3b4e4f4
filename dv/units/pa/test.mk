# Primitive assembly
UNIT_TESTS += pa
pa_TOP := tb_pa
pa_FILES := -f rtl/filelists/dm_pa.f dv/units/pa/tb_pa.sv
pa_CPP := dv/units/pa/pa_model.cpp
pa_ARGS :=
pa_SEEDS := 1 2 3
# The testbench models sample the design's outputs from plain always blocks
pa_VFLAGS := -Wno-fatal

# The same test with the homogeneous path enabled
UNIT_TESTS += pa_homog
pa_homog_TOP := tb_pa
pa_homog_FILES := $(pa_FILES)
pa_homog_CPP := $(pa_CPP)
pa_homog_ARGS :=
pa_homog_SEEDS := 1 2 3
# As above; the parameter turns the homogeneous path on
pa_homog_VFLAGS := -Wno-fatal -GHOMOG_EN=1
