# Memory switch
UNIT_TESTS += mem_switch
mem_switch_TOP := tb_mem_switch
mem_switch_FILES := -f rtl/filelists/dm_mem_switch.f -f rtl/filelists/dm_sim_macros.f dv/units/mem_switch/tb_mem_switch.sv
mem_switch_CPP :=
mem_switch_ARGS :=
mem_switch_SEEDS := 1 2 3 4 5 6
# The testbench model updates its own state with blocking assignments in its clocked block and
# samples the reset there, its loop variables are wider than the fields they index, and its
# clock starts from a declaration value
mem_switch_VFLAGS := -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET -Wno-PROCASSINIT

# Busy output against the work the switch holds, in sparse directed traffic
UNIT_TESTS += ms_busy
ms_busy_TOP := tb_ms_busy
ms_busy_FILES := -f rtl/filelists/dm_mem_switch.f -f rtl/filelists/dm_sim_macros.f dv/units/mem_switch/tb_ms_busy.sv
ms_busy_CPP :=
ms_busy_ARGS :=
ms_busy_SEEDS := 1 2
ms_busy_TIMEOUT := 120
# The memory model and the checker keep their state in blocking assignments inside clocked
# processes, which also sample the reset, and the idle clients' outputs are not looked at
ms_busy_VFLAGS := -Wno-BLKSEQ -Wno-SYNCASYNCNET -Wno-UNUSEDSIGNAL
