# Register file
UNIT_TESTS += regs
regs_TOP := tb_regs
regs_FILES := -f rtl/filelists/dm_regs.f dv/units/regs/tb_regs.sv
regs_CPP :=
regs_ARGS :=
regs_SEEDS := 1 2 3
# The testbench model samples the design's outputs from plain always blocks
regs_VFLAGS := -Wno-fatal

# Register header against the specification's register tables, run by a C++ stub that compiles
# the header first
UNIT_TESTS += regs_header
regs_header_TOP   :=
regs_header_FILES :=
regs_header_MAIN  := yes
regs_header_CPP   := dv/units/regs/regs_header.cpp
regs_header_ARGS  :=
