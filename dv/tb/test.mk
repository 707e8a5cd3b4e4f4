# Top-level tests of dm_tbr: the C++ harness in dv/tb around the reference model in dv/model

TOP_TB_FILES := -f rtl/filelists/dm_tbr.f -f rtl/filelists/dm_sim_macros.f dv/tb/dm_tbr_sva.sv \
                dv/tb/dm_slot_words_sva.sv
TOP_TB_CPP := $(sort $(wildcard dv/tb/*.cpp)) $(sort $(wildcard dv/model/*.cpp))

# $(1) test name as the harness knows it, $(2) seeds
define top_test
UNIT_TESTS += top_$(1)
top_$(1)_MAIN := yes
top_$(1)_TOP := dm_tbr
top_$(1)_FILES := $(TOP_TB_FILES)
top_$(1)_CPP := $(TOP_TB_CPP)
top_$(1)_ARGS := +test=$(1)
top_$(1)_SEEDS := $(2)
top_$(1)_SHARE := $(if $(filter triangle,$(1)),,top_triangle)
endef

# Scenes end to end, single-sample RGBA8
$(eval $(call top_test,triangle,1))
$(eval $(call top_test,quad,1))
$(eval $(call top_test,mesh,1 2))
$(eval $(call top_test,strips,1 2))
$(eval $(call top_test,draws,1 2))
$(eval $(call top_test,orders,1))
$(eval $(call top_test,hd,1))

# Corner cases
$(eval $(call top_test,slivers,1 2))
$(eval $(call top_test,discard_order,1 2))
$(eval $(call top_test,blend_order,1 2))
$(eval $(call top_test,w_zero,1))
$(eval $(call top_test,behind_eye,1))
$(eval $(call top_test,ring_exhausted,1))
$(eval $(call top_test,msaa,1))

# Depth planes at the ends of both fixed-point frames, at 4x sample positions and from the guard
# band to the far corners of 4096x2048 and 2048x4096, with depth tests that one D24 step decides.
# The far-corner passes load and store several hundred tiles, so the test gets a longer limit.
$(eval $(call top_test,depth_extremes,1 2))
top_depth_extremes_TIMEOUT := 600

# Every tile size with loads, clears and two to four targets, and the next tile of a buffer reaching
# block 0 while its previous tile's groups there are still at the shader
$(eval $(call top_test,tile_targets,1 2))
$(eval $(call top_test,handoff,1 2))

# Groups that test neither depth nor stencil taken into blocks that the previous tile of their slot
# has not drained, in every layout of one slot a buffer, with loads, discards, depth and stencil
# draws mixed in, the shader returning youngest first and the shader back-pressured
$(eval $(call top_test,held_groups,1 2))

# Errors
$(eval $(call top_test,err_opcode,1))
$(eval $(call top_test,err_length,1))
$(eval $(call top_test,err_sequence,1))
$(eval $(call top_test,err_config,1))
$(eval $(call top_test,err_nan,1))
$(eval $(call top_test,err_memory,1 2))
$(eval $(call top_test,err_tag,1))
$(eval $(call top_test,registers,1))

# Stops and command errors inside a pass, draw state across a dropped pass, and AXI IDs while
# one store, list, load or fetch response is held back 8000 cycles
$(eval $(call top_test,stop_in_pass,1 2))
$(eval $(call top_test,err_in_pass,1 2))
$(eval $(call top_test,invalid_pass_state,1 2))
$(eval $(call top_test,store_tag_held,1 2))
$(eval $(call top_test,read_tag_held,1 2))

# Reset in traffic, random initial state, back-pressure and shader returns youngest first
$(eval $(call top_test,reset_together,1 2))
$(eval $(call top_test,reset_quiesce,1 2))
$(eval $(call top_test,reset_random,1 2))
$(eval $(call top_test,rand_init,1 2 3))
$(eval $(call top_test,backpressure,1 2))
$(eval $(call top_test,reorder,1 2))

# Rate, gap and barycentric targets, measured and printed, one scene set a test. The back end
# renders the 1920x1080 front-end scenes after they are measured, which takes most of their run,
# so those two have longer wall-clock limits. The others finish well inside the default.
$(eval $(call top_test,perf_front_bins,1))
$(eval $(call top_test,perf_front_mesh,1))
$(eval $(call top_test,perf_front_scattered,1))
$(eval $(call top_test,perf_raster_40,1))
$(eval $(call top_test,perf_raster_120,1))
top_perf_front_mesh_TIMEOUT := 900
top_perf_front_scattered_TIMEOUT := 1200

# Small triangles against one triangle per two clocks and their tile gaps against 16 cycles:
# one-pixel triangles, and triangles of one 8x8 block each drawn opaque, blended, with a partial
# write mask and with a random blend state. The block scene again with every triangle depth
# tested, opaque or blended, with the depth discarded or stored, stencil tested, and depth tested
# in a deep 4x layout of three targets, whose rate is printed only. Dense 32x32 tiles between
# sparse ones.
$(eval $(call top_test,perf_small,1 2 3))

# Dense tiles between sparse ones, in 32x32 tiles depth tested and in 16x16 tiles one dense in
# eight
$(eval $(call top_test,perf_small_tiles,1 2 3))

# The tile gap and raster rate again with the colour target, and with colour and depth, loaded in
# every tile, the gap at the resumes of a partial render, and the gap on 16x16 tiles that load
$(eval $(call top_test,load_gap,1))
top_load_gap_TIMEOUT := 900
$(eval $(call top_test,load_gap_resume,1))
$(eval $(call top_test,load_gap_small,1))
top_load_gap_resume_TIMEOUT := 600
top_load_gap_small_TIMEOUT := 600

# Tile rates of the slot pool: the gap on two cleared opaque layers, judged against 16 cycles,
# and the gaps of tiles whose store outlasts their rendering, printed with the store's arithmetic
$(eval $(call top_test,slot_two_layer,1))
$(eval $(call top_test,slot_store_bound,1))
top_slot_store_bound_TIMEOUT := 600

# Tile loads against the stores around them: a load read while the buffer's previous tile is
# stored, loads behind a stalled write path, loads across job boundaries, tile sizes changing in
# a buffer, and a reset while tiles load
$(eval $(call top_test,load_ahead,1 2))
$(eval $(call top_test,load_slow_write,1 2))
$(eval $(call top_test,load_job_boundary,1 2))
$(eval $(call top_test,load_sizes,1 2))
$(eval $(call top_test,reset_load,1 2))

# Loads and stores of every line at job and pass boundaries, in job order: resumed one-tile and
# two-tile passes, resumed tiles stored without a load, a pass reading what a pass of another
# tile size stored, resumed 4x tiles resolved by streaming, and resumed 16x16 tiles of one line
# each with many stores in flight behind a slow write path
$(eval $(call top_test,order_resume_small,1 2))
$(eval $(call top_test,order_untouched,1 2))
$(eval $(call top_test,order_pass_sizes,1 2))
$(eval $(call top_test,order_resume_msaa,1 2))
$(eval $(call top_test,order_small_tiles,1 2))

# Tile-slot layouts: 32x16 and 16x16 passes of one to eight layers at 1x and 4x, back-to-back
# sparse passes with other clear values, slot layout changes both ways with sparse last tiles,
# resumed 16x16 passes that load, and a reset with many 16x16 tiles open
$(eval $(call top_test,slot_layers,1 2))
$(eval $(call top_test,slot_clears,1 2))
$(eval $(call top_test,slot_layouts,1 2))
$(eval $(call top_test,slot_resume,1 2))
$(eval $(call top_test,slot_reset,1 2))
# The layer and layout scenes run close to five minutes with the coverage counters on a loaded
# machine, so they get longer wall-clock limits
top_slot_layers_TIMEOUT := 900
top_slot_layouts_TIMEOUT := 900

# Long runs, declared only with LONG=yes because make test runs every declared test: a 3840x2160
# pass, partial renders at 4x and the long random scenes, one set with back-pressure and the
# shader returning youngest first
ifeq ($(LONG),yes)
$(eval $(call top_test,uhd,1))
$(eval $(call top_test,ring_exhausted_msaa,1))
$(eval $(call top_test,long_random,11 12 13))
$(eval $(call top_test,long_backpressure,21 22))
$(eval $(call top_test,long_reorder,31 32))
top_long_random_LONG := yes
top_long_backpressure_LONG := yes
top_long_random_TIMEOUT := 1800
top_long_backpressure_TIMEOUT := 1800
top_long_reorder_LONG := yes
top_long_reorder_TIMEOUT := 1800
endif
