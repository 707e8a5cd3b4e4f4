# List writer against its reference model; the seed picks the scenario (see the testbench)

UNIT_TESTS += list_writer list_writer_perf

list_writer_TOP   := tb_list_writer
list_writer_FILES := -f rtl/filelists/dm_list_writer.f -f rtl/filelists/dm_sim_macros.f \
                     dv/units/list_writer/tb_list_writer.sv
list_writer_CPP   := dv/units/list_writer/lw_model.cpp dv/units/list_writer/lw_dpi.cpp
list_writer_ARGS  := +passes=12
list_writer_SEEDS := 1 2 3 5 6 7 8 10
# The testbench keeps its counters in blocking assignments inside its clocked process and
# initialises them where they are declared. Unrolling stays short because the macro models'
# bit-by-bit power-up loops otherwise turn into hundreds of megabytes of C++.
list_writer_VFLAGS := -Wno-BLKSEQ -Wno-PROCASSINIT --unroll-count 16

# Seeds 4 and 9 run the bandwidth scenario, which checks the strip's bytes per triangle against
# the write capacity of the two ports
list_writer_perf_TOP    := $(list_writer_TOP)
list_writer_perf_FILES  := $(list_writer_FILES)
list_writer_perf_CPP    := $(list_writer_CPP)
list_writer_perf_ARGS   := $(list_writer_ARGS)
list_writer_perf_SEEDS  := 4 9
list_writer_perf_VFLAGS := $(list_writer_VFLAGS)
list_writer_perf_SHARE  := list_writer

# The bandwidth scenario judged only by its line writes against the ring layout
UNIT_TESTS += list_writer_lines
list_writer_lines_TOP    := $(list_writer_TOP)
list_writer_lines_FILES  := $(list_writer_FILES)
list_writer_lines_CPP    := $(list_writer_CPP)
list_writer_lines_ARGS   := $(list_writer_ARGS) +lines_only
list_writer_lines_SEEDS  := 4 9
list_writer_lines_VFLAGS := $(list_writer_VFLAGS)
list_writer_lines_SHARE  := list_writer

# Passes from the first clock after each reset over alternating table areas, with resets that
# may land while a pass waits for the table to be cleared
UNIT_TESTS += list_writer_start
list_writer_start_TOP    := $(list_writer_TOP)
list_writer_start_FILES  := $(list_writer_FILES)
list_writer_start_CPP    := $(list_writer_CPP)
list_writer_start_ARGS   := $(list_writer_ARGS) +scenario=5
list_writer_start_SEEDS  := 1 2 3
list_writer_start_VFLAGS := $(list_writer_VFLAGS)
list_writer_start_SHARE  := list_writer

# The same with write responses slow enough to use up every write tag
UNIT_TESTS += list_writer_slow
list_writer_slow_TOP    := $(list_writer_TOP)
list_writer_slow_FILES  := $(list_writer_FILES)
list_writer_slow_CPP    := $(list_writer_CPP)
list_writer_slow_ARGS   := $(list_writer_ARGS) +scenario=5 +lat_min=800 +lat_max=1200 +wr_ready_pct=100
list_writer_slow_SEEDS  := 4
list_writer_slow_VFLAGS := $(list_writer_VFLAGS)
list_writer_slow_SHARE  := list_writer

# The source stops in front of random packets of a pass and before every pass end, and the
# writer must become idle with the pass open and resume it
UNIT_TESTS += list_writer_pause
list_writer_pause_TOP    := $(list_writer_TOP)
list_writer_pause_FILES  := $(list_writer_FILES)
list_writer_pause_CPP    := $(list_writer_CPP)
list_writer_pause_ARGS   := $(list_writer_ARGS) +scenario=6
list_writer_pause_SEEDS  := 1 2 3
list_writer_pause_VFLAGS := $(list_writer_VFLAGS)
list_writer_pause_SHARE  := list_writer

# Every 400th write response comes 8000 clocks late while the others return in any order, so
# the write tags come round to the held one
UNIT_TESTS += list_writer_hold
list_writer_hold_TOP    := $(list_writer_TOP)
list_writer_hold_FILES  := $(list_writer_FILES)
list_writer_hold_CPP    := $(list_writer_CPP)
list_writer_hold_ARGS   := $(list_writer_ARGS) +scenario=0 +hold_every=400 +hold_cycles=8000
list_writer_hold_SEEDS  := 1 2
list_writer_hold_VFLAGS := $(list_writer_VFLAGS)
list_writer_hold_SHARE  := list_writer
