# Switch matcher harness in simulation, run by make formal; each seed draws its own slot table

FORMAL_SIMS += sva_ms_sched
sva_ms_sched_TOP    := tb_ms_sched_check
sva_ms_sched_FILES  := +incdir+rtl/common rtl/common/dm_tbr_pkg.sv rtl/mem/dm_ms_sched.sv \
                       dv/formal/mem_switch/fv_ms_sched.sv dv/formal/mem_switch/tb_ms_sched_check.sv
sva_ms_sched_SEEDS  := 1 2 3 4 5 6
# The harness starts from a declaration value, keeps its bookkeeping in loops with blocking
# temporaries inside clocked blocks and clears it on the reset that the matcher takes
# asynchronously, and the testbench reads the harness's counters
sva_ms_sched_VFLAGS := --timescale 1ns/1ps -Wno-PROCASSINIT -Wno-BLKSEQ -Wno-SYNCASYNCNET \
                       -Wno-UNUSEDSIGNAL
