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

# Keep a free track beside every port pin so that each pin can be reached
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# Place pins on every track for the units that routed that way
ifneq ($(filter $(BRY_UNIT),bry_lsm bry_unpack_bq),)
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

# Repair slew and capacitance with a 10% margin at placement and after global
# routing. Without it bry_protect_tx routed with three CRC pins 2% to 3% over
# the slew limit at WC, which no step after detailed routing repairs.
export SLEW_MARGIN = 10
export CAP_MARGIN = 10

export PLACE_DENSITY = 0.55

# Repair setup with a margin where a port-to-port path closes after global
# routing but not after detailed routing. In bry_replay_valid the path from
# the free index through the resend scan to the scan outputs had +4.1 ps
# after global routing and -6.3 ps at WC after detailed routing.
ifneq ($(filter $(BRY_UNIT),bry_replay_valid),)
export SETUP_SLACK_MARGIN = 50
endif

# Size the die from the port pins where a 30% utilized die leaves fewer
# than 1.5 two-track places per pin. Detailed routing of bry_axi_mgr did not
# converge with its pins one track apart, bry_unpack_place would have 0.88
# places per pin and bry_unpack_parse 1.45. Each pin takes two tracks of
# 0.048 um on M4 (sides) or M5 (top and bottom), and half again as many
# places as pins leave room for the corners and for pins to sit near their
# logic. The side of the square die is therefore 2 x 0.048 x 1.5 / 4 =
# 0.036 um per pin, rounded up to a whole micron, with the core 2 um inside.
# That is 174 um for bry_axi_mgr (28% utilized), 140 um for bry_unpack_parse
# (29%) and 242 um for bry_unpack_place (10%). The syndrome and correct stages
# of bry_protect_rx would have 1.39 and 0.89 places per pin and get 111 um
# (26%) and 147 um (10%).
BRY_PORT_PINS = bry_axi_mgr:4832 bry_unpack_parse:3872 bry_unpack_place:6698 \
                bry_protect_rx_syndrome:3078 bry_protect_rx_correct:4056
# The control part of bry_unpack_place would have 1.11 places per pin and gets
# 64 um (17%). Its data slice sits at the limit (1.51 synthesized alone, one
# slice 1.4975 in the synthesis of the unit), so it gets a 95 um die (32%).
BRY_PORT_PINS += bry_unpack_place_control:1758 bry_unpack_place_data:2638
BRY_PIN_UNITS = $(foreach u,$(BRY_PORT_PINS),$(firstword $(subst :, ,$(u))))
BRY_PINS = $(patsubst $(BRY_UNIT):%,%,$(filter $(BRY_UNIT):%,$(BRY_PORT_PINS)))
ifneq ($(BRY_PINS),)
BRY_SIDE := $(shell echo $$(( ($(BRY_PINS) * 36 + 999) / 1000 )))
BRY_CORE := $(shell echo $$(( $(BRY_SIDE) - 2 )))
export DIE_AREA = 0 0 $(BRY_SIDE) $(BRY_SIDE)
export CORE_AREA = 2 2 $(BRY_CORE) $(BRY_CORE)
endif

# Size every other die from the utilization, except bry_reorder and
# bry_unpack_rbuf below
ifeq ($(filter $(BRY_UNIT),$(BRY_PIN_UNITS) bry_reorder bry_unpack_rbuf),)
export CORE_UTILIZATION = 30
endif

# Place the 62 tiles of bry_reorder as columns facing 12 um channels
# (arithmetic in the script), because the automatic placement left
# horizontal overflow beside its banks. The array is 8 x 28.8 = 230.4 um
# wide and 4 x 33.6 = 134.4 um tall. A ring of rows 10 um wide at the sides
# and 20 um above and below holds the port logic, inside a 2 um margin, so
# the core is 48% utilized (20,832 um2 of cells and tiles).
ifeq ($(BRY_UNIT),bry_reorder)
export DIE_AREA = 0 0 254.4 178
export CORE_AREA = 2 2 252.4 176
export MACRO_PLACEMENT_TCL = $(BRY_ROOT)/syn/bry_reorder_macros.tcl
# Keep the 3,117 pins off the sides so that the slot buses run along the
# channels and never across the columns
export PLACE_PINS_ARGS += -exclude left:* -exclude right:*
# Stop at the grid step if a supply net misses a tile or a row. Three VDD
# straps overlap the start of the channel rows by 0.012 um, where the grid
# step removes their vias to M2 (PDN-0195), and two VSS straps overlap the
# ends of tile pins by 0.02 um, where it places no via (PDN-0110). The next
# strap of each net still reaches every row and tile.
export POST_PDN_TCL = $(BRY_ROOT)/syn/supply_check.tcl
endif

# Place the 68 tiles of bry_unpack_rbuf as columns facing 16 um channels
# (arithmetic in the script). On the 283 um die of the automatic placement
# the two halves of a RAM column, which share 64 write data nets and meet at
# one read multiplexer, stood 86 um apart on average and 200 um at most, so
# those nets crossed other tiles, where only M5 to M7 are free. The
# routability-driven placement ended with an overflow estimate of 660. The
# array is 9 x 32.64 = 293.76 um wide and 4 x 33.6 = 134.4 um tall, inside
# a ring of rows 10 um wide at the sides and 20 um above and below, and a
# 2 um margin. The core is 44% utilized (23,923 um2 of cells and tiles
# before hold repair).
ifeq ($(BRY_UNIT),bry_unpack_rbuf)
export DIE_AREA = 0 0 317.76 178
export CORE_AREA = 2 2 315.76 176
export MACRO_PLACEMENT_TCL = $(BRY_ROOT)/syn/bry_unpack_rbuf_macros.tcl
# Keep the 3,124 pins off the sides so that each column meets its 192 port
# bits at the top or bottom edge, in line with its channel
export PLACE_PINS_ARGS += -exclude left:* -exclude right:*
# Stop at the grid step if a supply net misses a tile or a row
export POST_PDN_TCL = $(BRY_ROOT)/syn/supply_check.tcl
endif
