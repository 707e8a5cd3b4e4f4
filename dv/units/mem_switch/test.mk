# Memory switch
UNIT_TESTS += mem_switch
mem_switch_TOP := tb_mem_switch
mem_switch_FILES := -f rtl/filelists/dm_mem_switch.f -f rtl/filelists/dm_sim_macros.f dv/units/mem_switch/tb_mem_switch.sv
mem_switch_CPP :=
mem_switch_ARGS :=
mem_switch_SEEDS := 1 2 3
# The testbench model is written in plain always blocks with blocking updates of its own state
mem_switch_VFLAGS := -Wno-fatal
