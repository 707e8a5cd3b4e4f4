UNIT_TESTS += raster
raster_TOP := tb_raster
raster_FILES := -f rtl/filelists/dm_raster.f -f rtl/filelists/dm_sim_macros.f dv/units/raster/tb_raster.sv
raster_CPP := dv/units/raster/raster_ref.cpp dv/units/raster/raster_homog.cpp \
              dv/units/setup/homog_model.cpp dv/units/setup/geometry_model.cpp
raster_ARGS :=
raster_SEEDS := 1 2 3
raster_TIMEOUT := 600
# The testbench drives and samples from plain always blocks with delays inside the cycle
raster_VFLAGS := --timescale 1ns/1ps -Wno-fatal
