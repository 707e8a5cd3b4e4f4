UNIT_TESTS += scoreboard
scoreboard_TOP := tb_scoreboard
scoreboard_FILES := -f rtl/filelists/dm_scoreboard.f -f rtl/filelists/dm_sim_macros.f dv/units/scoreboard/tb_scoreboard.sv
scoreboard_CPP :=
scoreboard_ARGS :=
scoreboard_SEEDS := 1 2 3
# The testbench models read the design's outputs from plain always blocks with delays
scoreboard_VFLAGS := --timescale 1ns/1ps -Wno-fatal
