# Memory switch
UNIT_TESTS += mem_switch
mem_switch_TOP := tb_mem_switch
mem_switch_FILES := -f rtl/filelists/dm_mem_switch.f -f rtl/filelists/dm_sim_macros.f dv/units/mem_switch/tb_mem_switch.sv
mem_switch_CPP :=
mem_switch_ARGS :=
mem_switch_SEEDS := 1 2 3
# The testbench model updates its own state with blocking assignments in its clocked block and
# samples the reset there, its loop variables are wider than the fields they index, and its
# clock starts from a declaration value
mem_switch_VFLAGS := -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET -Wno-PROCASSINIT
