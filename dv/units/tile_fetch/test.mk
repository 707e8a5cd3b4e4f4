# Functional test of the fetcher, and its throughput measurement as a test of its own
UNIT_TESTS += tile_fetch tile_fetch_rate
tile_fetch_TOP := tb_tile_fetch
tile_fetch_FILES := -f rtl/filelists/dm_tile_fetch.f -f rtl/filelists/dm_sim_macros.f \
                    dv/units/tile_fetch/tb_tile_pkg.sv dv/units/tile_fetch/tb_tile_mem.sv \
                    dv/units/tile_fetch/tb_tile_fetch.sv
tile_fetch_CPP :=
tile_fetch_ARGS :=
tile_fetch_SEEDS := 1 2 3
# The testbench declares helpers that not every sequence uses, and its random choices narrow
# values on purpose
tile_fetch_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
                     -Wno-BLKSEQ -Wno-UNSIGNED -Wno-CMPCONST -Wno-DECLFILENAME \
                     -Wno-PROCASSINIT -Wno-SYNCASYNCNET

tile_fetch_rate_SHARE := tile_fetch
tile_fetch_rate_TOP := $(tile_fetch_TOP)
tile_fetch_rate_FILES := $(tile_fetch_FILES)
tile_fetch_rate_CPP :=
tile_fetch_rate_ARGS := +throughput
tile_fetch_rate_SEEDS := 1
tile_fetch_rate_VFLAGS := $(tile_fetch_VFLAGS)
