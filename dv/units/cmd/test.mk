# Command processor
UNIT_TESTS += cmd
cmd_TOP := tb_cmd
cmd_FILES := -f rtl/filelists/dm_cmd.f -f rtl/filelists/dm_sim_macros.f +incdir+dv/units/cmd dv/units/cmd/tb_cmd.sv
cmd_CPP :=
cmd_ARGS :=
cmd_SEEDS := 1 2 3 4 5 6
# The testbench models sample the design's outputs from plain always blocks
cmd_VFLAGS := -Wno-fatal
