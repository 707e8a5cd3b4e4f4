UNIT_TESTS += resolve
resolve_TOP := tb_resolve
resolve_FILES := -f rtl/filelists/dm_resolve.f rtl/back/dm_tile_buffer_bank.sv rtl/back/dm_tile_buffer.sv -f rtl/filelists/dm_sim_macros.f dv/units/resolve/tb_resolve.sv
resolve_CPP := dv/units/resolve/resolve_model.cpp
resolve_ARGS :=
resolve_SEEDS := 1 2 3
# The testbench reads only some fields of the structs it builds, sizes DPI arguments loosely and
# samples the reset it drives on the clock
resolve_VFLAGS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-SYNCASYNCNET
resolve_TIMEOUT := 120
UNIT_TESTS += resolve_half
resolve_half_TOP := tb_resolve_half
resolve_half_FILES := -f rtl/filelists/dm_resolve.f dv/units/resolve/tb_resolve_half.sv
resolve_half_CPP := dv/units/resolve/resolve_half_ref.cpp
resolve_half_ARGS :=
resolve_half_SEEDS := 1 2 3
# The resolve package's other parameters have no user in this build
resolve_half_VFLAGS := -Wno-UNUSEDPARAM
resolve_half_TIMEOUT := 120

# The rate scenario measures load and store bandwidth and checks the resolved store rate
UNIT_TESTS += resolve_rate
resolve_rate_TOP := $(resolve_TOP)
resolve_rate_FILES := $(resolve_FILES)
resolve_rate_CPP := $(resolve_CPP)
resolve_rate_ARGS := +rate
resolve_rate_SEEDS := 1
resolve_rate_VFLAGS := $(resolve_VFLAGS)
resolve_rate_TIMEOUT := 120
resolve_rate_SHARE := resolve

# Hand-off scenes: cleared tiles with few samples behind a slow write path
UNIT_TESTS += resolve_handoff
resolve_handoff_TOP := $(resolve_TOP)
resolve_handoff_FILES := $(resolve_FILES)
resolve_handoff_CPP := $(resolve_CPP)
resolve_handoff_ARGS := +handoff
resolve_handoff_SEEDS := 1 2 3 4
resolve_handoff_VFLAGS := $(resolve_VFLAGS)
resolve_handoff_TIMEOUT := 300
resolve_handoff_SHARE := resolve

# Hand-off scenes that load every attachment, so that load lines wait for the read-out
UNIT_TESTS += resolve_handoff_load
resolve_handoff_load_TOP := $(resolve_TOP)
resolve_handoff_load_FILES := $(resolve_FILES)
resolve_handoff_load_CPP := $(resolve_CPP)
resolve_handoff_load_ARGS := +handoff_load
resolve_handoff_load_SEEDS := 1 2 3 4
resolve_handoff_load_VFLAGS := $(resolve_VFLAGS)
resolve_handoff_load_TIMEOUT := 300
resolve_handoff_load_SHARE := resolve

# Order scenes: passes of one to forty tiles in two or three jobs behind a slow write path
UNIT_TESTS += resolve_order
resolve_order_TOP := $(resolve_TOP)
resolve_order_FILES := $(resolve_FILES)
resolve_order_CPP := $(resolve_CPP)
resolve_order_ARGS := +order
resolve_order_SEEDS := 1 2 3 4
resolve_order_VFLAGS := $(resolve_VFLAGS)
resolve_order_TIMEOUT := 300
resolve_order_SHARE := resolve
