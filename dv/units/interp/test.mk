UNIT_TESTS += interp
interp_TOP := tb_interp
interp_FILES := -f rtl/filelists/dm_interp.f -f rtl/filelists/dm_sim_macros.f dv/units/interp/tb_interp.sv
interp_CPP := dv/units/interp/interp_ref.cpp dv/units/interp/interp_homog.cpp \
              dv/units/setup/homog_model.cpp dv/units/setup/geometry_model.cpp
interp_ARGS :=
interp_SEEDS := 1 2 3
interp_TIMEOUT := 600
# The testbench drives and samples from plain always blocks with delays inside the cycle
interp_VFLAGS := --timescale 1ns/1ps -Wno-fatal
