# OpenROAD flow configuration for ASAP7

export PLATFORM    = asap7
export DESIGN_NAME = bry_top
export DESIGN_NICKNAME = bry_top

export BRY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(addprefix $(BRY_ROOT)/,$(shell sed -e 's/\#.*//' $(BRY_ROOT)/rtl/bry.f))
export VERILOG_DEFINES = -DSYNTHESIS -DBRY_ASAP7_MACROS
export SDC_FILE = $(BRY_ROOT)/syn/bry_top.sdc

# Lay out one unit through its flat-port wrapper (BRY_UNIT=bry_lsm)
ifneq ($(BRY_UNIT),)
export DESIGN_NAME = $(BRY_UNIT)_flat
export VERILOG_FILES += $(BRY_ROOT)/syn/$(BRY_UNIT)_flat.sv

# Place pins on every track. The wrappers bring the 1,024-bit buses out as
# pins (4,294 on bry_lsm), more than the default spacing fits around its die.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Keep the units as separate modules. The -noabc flag only skips the quick
# ABC pass inside synth, and the flow still maps the cells with ABC, which
# stalls on the flattened design but finishes module by module.
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=

# Macros behind the RAM wrappers
BRY_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(BRY_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BRY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Space the macros 12 um apart on their pin sides. Rows stop 2 um short of
# each macro, so at a 2 um halo no row was left between macros, and the clock
# and hold buffers of their pins were placed up to 110 um away (364 ps of clock
# skew across the bry_reorder macros, and 6,329 hold buffers that detailed
# placement could not legalize). The lower utilization makes room for the
# wider spacing.
export MACRO_PLACE_HALO = 6 2
export GDS_ALLOW_EMPTY = fake.*
# Repair hold with a margin: the flow's estimate after routing differs from
# the extracted parasitics, and bry_lsm closed hold at BC but missed it by
# 3.9 ps at WC on a port path with no margin
export HOLD_SLACK_MARGIN = 10

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55
