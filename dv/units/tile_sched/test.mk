UNIT_TESTS += tile_sched
tile_sched_TOP := tb_tile_sched
# The fetcher forwards the scheduler's header reads, so its sources come in too
tile_sched_FILES := -f rtl/filelists/dm_tile_sched.f -f rtl/filelists/dm_sim_macros.f \
                    rtl/back/dm_tile_fetch_pkg.sv rtl/back/dm_tile_fetch_list.sv \
                    rtl/back/dm_tile_fetch_slots.sv rtl/back/dm_tile_fetch_state.sv \
                    rtl/back/dm_tile_fetch_out.sv rtl/back/dm_tile_fetch_rec.sv \
                    rtl/back/dm_tile_fetch.sv \
                    dv/units/tile_fetch/tb_tile_pkg.sv dv/units/tile_fetch/tb_tile_mem.sv \
                    dv/units/tile_sched/tb_tile_sched.sv
tile_sched_CPP :=
tile_sched_ARGS :=
tile_sched_SEEDS := 1 2 3
# The testbench declares helpers that not every sequence uses, and its random choices narrow
# values on purpose; the resolve and rasterizer models share queues between their processes
tile_sched_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
                     -Wno-BLKSEQ -Wno-UNSIGNED -Wno-CMPCONST -Wno-DECLFILENAME \
                     -Wno-PROCASSINIT -Wno-SYNCASYNCNET -Wno-MULTIDRIVENPROC
