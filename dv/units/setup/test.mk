# Triangle setup against the C++ model, with mesh, tie, box and rate checks
UNIT_TESTS += setup
setup_TOP := tb_setup
setup_FILES := -f rtl/filelists/dm_setup.f dv/units/setup/tb_setup.sv
setup_CPP := dv/units/setup/geometry_model.cpp dv/units/setup/geometry_stimulus.cpp \
             dv/units/setup/setup_dpi.cpp
setup_ARGS :=
setup_SEEDS := 1 2 3
# The testbench drives and samples from plain always blocks with blocking bookkeeping
setup_VFLAGS := -Wno-fatal

# Homogeneous-path setup against the C++ models
UNIT_TESTS += setup_homog
setup_homog_TOP := tb_setup_homog
setup_homog_FILES := -f rtl/filelists/dm_setup.f dv/units/setup/tb_setup_homog.sv
setup_homog_CPP := dv/units/setup/geometry_model.cpp dv/units/setup/homog_model.cpp \
                   dv/units/setup/setup_homog_dpi.cpp
setup_homog_ARGS :=
setup_homog_SEEDS := 1 2 3
# The testbench drives and samples from plain always blocks with blocking bookkeeping
setup_homog_VFLAGS := -Wno-fatal
