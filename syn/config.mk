# ASAP7 layout settings for the OpenROAD flow, one unit of Dormouse-TBR at a time

PNR_TOP ?= dm_regs

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

SYN_DIR   := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

export SDC_FILE = $(SYN_DIR)/constraints.sdc
export VERILOG_FILES := $(addprefix $(REPO_ROOT)/, \
  $(shell cd $(REPO_ROOT) && python3 dv/scripts/filelist.py sources rtl/filelists/$(PNR_TOP).f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/common

# RAM macros that the wrappers can choose
RAM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_2048x39 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeram_32x46 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# The depth unit's 146 macros stand in one row per FIFO, each with a free
# channel on its pin side. Rows are cut across the whole channel, so no cells
# crowd the pins, and the die is a little larger for the room this takes.
ifeq ($(PNR_TOP),dm_depth)
export CORE_UTILIZATION    = 40
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/depth_macros.tcl
export MACRO_ROWS_HALO_X   = 5
endif

# The RAM macro data pins of the scoreboard's metadata and of the rasterizer's
# primitive FIFO come within a fraction of a ps of their hold limit at BC after
# routing, so the repairs of these units keep 10 ps of hold margin.
ifneq ($(filter dm_scoreboard dm_raster,$(PNR_TOP)),)
export HOLD_SLACK_MARGIN = 10
endif

# Timing steps. The repair after the clock tree runs in port_timing.tcl, once
# the ports count from the tree.
export PRE_CTS_TCL            = $(SYN_DIR)/time_resets.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(SYN_DIR)/port_timing.tcl
export POST_FINAL_REPORT_TCL  = $(SYN_DIR)/corner_report.tcl
