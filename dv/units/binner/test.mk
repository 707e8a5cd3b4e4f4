# Binner against the C++ model, with coverage scans, walk order and rate checks
UNIT_TESTS += binner
binner_TOP := tb_binner
binner_FILES := -f rtl/filelists/dm_binner.f dv/units/binner/tb_binner.sv
binner_CPP := dv/units/setup/geometry_model.cpp dv/units/setup/geometry_stimulus.cpp \
              dv/units/setup/homog_model.cpp dv/units/binner/binner_dpi.cpp
binner_ARGS :=
binner_SEEDS := 1 2 3
# The testbench drives and samples from plain always blocks with blocking bookkeeping
binner_VFLAGS := -Wno-fatal
