# OpenROAD flow configuration for ASAP7

export PLATFORM    = asap7
export DESIGN_NAME = bry_top
export DESIGN_NICKNAME = bry_top

export BRY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
comma := ,

export VERILOG_FILES = $(addprefix $(BRY_ROOT)/,$(shell sed -e 's/\#.*//' $(BRY_ROOT)/rtl/bry.f))
export VERILOG_DEFINES = -DSYNTHESIS -DBRY_ASAP7_MACROS
export SDC_FILE = $(BRY_ROOT)/syn/bry_top.sdc

# Ports of the block itself, which the SDC times from the clk port. In a
# unit's layout every other pin joins two layout parts of the block.
export BRY_BOUNDARY_PORTS = *

# Layout units of a release
BRY_LAYOUT_PARTS = bry_lsm bry_axi_mgr bry_reorder bry_protect_tx bry_protect_rx_syndrome \
                   bry_protect_rx_correct bry_protect_rx_check bry_unpack_parse \
                   bry_unpack_place_control bry_unpack_place_data bry_unpack_rbuf \
                   bry_unpack_wbuf bry_unpack_axq bry_unpack_bq bry_unpack_credit \
                   bry_replay_entry bry_replay_valid bry_replay_send bry_replay_free \
                   bry_replay_ctrl bry_axi_sub_wstage bry_axi_sub_wtab bry_axi_sub_rtab \
                   bry_axi_sub_axq bry_axi_sub_ctrl bry_pack_slice0 bry_pack_slice1 \
                   bry_pack_select

# Lay out one unit through its flat-port wrapper (BRY_UNIT=bry_lsm)
ifneq ($(BRY_UNIT),)
export DESIGN_NAME = $(BRY_UNIT)_flat
export VERILOG_FILES += $(BRY_ROOT)/syn/$(BRY_UNIT)_flat.sv

export BRY_BOUNDARY_PORTS = rst_n phy_* apb_* s_axi_* m_axi_*

# Name the part pins of bry_axi_sub that connect straight to s_axi ports
BRY_BOUNDARY_PINS = bry_axi_sub_axq:in_data* \
                    bry_axi_sub_wstage:push_data*,push_strb*,push_last \
                    bry_axi_sub_rtab:alloc_id*,alloc_len*,rvalid,rready,rid*,rdata*,rresp*,rlast \
                    bry_axi_sub_wtab:alloc_id*,wvalid,wready,wlast,bvalid,bready,bid*,bresp*
export BRY_BOUNDARY_PORTS += $(subst $(comma), ,$(patsubst $(BRY_UNIT):%,%,$(filter $(BRY_UNIT):%,$(BRY_BOUNDARY_PINS))))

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

# Repair timing after clock tree synthesis in syn/hold_repair.tcl instead of
# the flow's own step, which stops at a cap of hold buffers of a fifth of the
# cell count. Each input of the block needs about the clock's insertion delay
# in buffers, and bry_lsm has 1,082 such inputs.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(BRY_ROOT)/syn/hold_repair.tcl
export BRY_BUFFER_PERCENT = 80

# Repair slew and capacitance with a 10% margin at placement and after global
# routing. Without it bry_protect_tx routed with three CRC pins 2% to 3% over
# the slew limit at WC, which no step after detailed routing repairs.
export SLEW_MARGIN = 10
export CAP_MARGIN = 10

export PLACE_DENSITY = 0.55

# Repair slew with a 25% margin in the two units built around a CRC of the
# whole flit. With the 10% margin bry_protect_rx_check routed with 4 slew
# violations at WC on XOR inputs of that CRC (worst 324.4 ps against the
# library's 320 ps), and without a margin bry_protect_tx had 3 (330.2 ps).
# The parasitics extracted after detailed routing exceed the estimate from
# global routing on these high-fanout nets, and no step after detailed
# routing repairs slew.
ifneq ($(filter $(BRY_UNIT),bry_protect_tx bry_protect_rx_check),)
export SLEW_MARGIN = 25
endif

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

# Size every other die from the utilization, except bry_reorder,
# bry_unpack_rbuf and bry_replay_send below
ifeq ($(filter $(BRY_UNIT),$(BRY_PIN_UNITS) bry_reorder bry_unpack_rbuf bry_replay_send),)
export CORE_UTILIZATION = 30
endif

# Leave room in bry_lsm for the hold buffers of its 1,082 inputs. At 30%
# utilization and a density of 0.55 the 9,276 buffers that the clock tree
# step inserted raised the cell count from 13,000 to 22,300, and global
# routing ended with 25,500 overflowed resources.
# On the larger die the clock tree grows too, and 10,753 buffers, four fifths
# of the cell count, left the hold at -55.8 ps.
ifeq ($(BRY_UNIT),bry_lsm)
export CORE_UTILIZATION = 18
export PLACE_DENSITY = 0.35
export BRY_BUFFER_PERCENT = 100
endif

# Place the register-file tiles of bry_reorder and bry_unpack_rbuf in columns
# of facing pairs. A fakeregfile_128x64 tile is 8.36 um by 33.6 um and has its
# 210 signal pins on its west edge, on M4 at a 0.144 um pitch. The two halves
# of a RAM column face each other across a channel (the left one mirrored,
# MY), and the pairs stand back to back, so a channel takes 2 x 210 = 420
# pins. Each pin turns onto its own vertical track in the channel, on M3 or
# M5, at 1 / 0.036 + 1 / 0.048 = 48.6 tracks per um, or 36.5 after the 25%
# that the platform holds back for global routing. A channel therefore needs
# at least 420 / 36.5 = 11.5 um.
#
# Channel p takes columns 2p and 2p + 1 of both banks, in four levels from the
# bottom: bank 0 column 2p, bank 1 column 2p, bank 0 column 2p + 1, bank 1
# column 2p + 1. The two tiles of a level share their 64 write data bits, and
# their read data meets at one multiplexer in the channel. The levels stand
# 0.384 um (8 M4 tracks) apart, so the array is 4 x 33.6 + 3 x 0.384 =
# 135.552 um tall. A ring of rows 10 um wide at the sides and about 20 um
# above and below holds the port logic, inside a 2 um margin.
ifneq ($(filter $(BRY_UNIT),bry_reorder bry_unpack_rbuf bry_replay_send),)
export MACRO_PLACEMENT_TCL = $(BRY_ROOT)/syn/column_macros.tcl
# Start the array 21.6 um up rather than 22 um to keep the tile origins on the
# 0.048 um M4 grid, so that their pins sit on tracks
export BRY_COLUMN_ORIGIN = 12.0 21.6
# Stacked with no gap, the lowest read data pin of each upper fakeram7_256x256
# tile of bry_replay_send (0.048 um above its outline) kept one M4 spacing
# violation against the tile below through 50 detailed-routing iterations, 4
# in all. A gap of 8 M4 tracks keeps the tile origins on the grid.
export BRY_COLUMN_GAP = 0.384
# Keep the port pins off the sides, so that each column meets its port bits at
# the top or bottom edge, in line with its channel, and the buses run along
# the channels and never across the columns
export PLACE_PINS_ARGS += -exclude left:* -exclude right:*
# Stop at the grid step if a supply net misses a tile or a row
export POST_PDN_TCL = $(BRY_ROOT)/syn/supply_check.tcl
endif

# Lay out bry_reorder in 8 channels, because the automatic placement left
# horizontal overflow beside its banks. The array is 8 x 28.8 = 230.4 um wide,
# so the die is 230.4 + 2 x 12 = 254.4 um wide and 21.6 + 135.552 + 20.848 =
# 178 um tall. The core is 48% utilized (20,832 um2 of cells and tiles).
ifeq ($(BRY_UNIT),bry_reorder)
export DIE_AREA = 0 0 254.4 178
export CORE_AREA = 2 2 252.4 176
# Take the bank from u_bank and the half from the g_bank index below it
export BRY_COLUMN_PATTERN = u_bank([01])\W.*g_bank\\?\[([01])\\?\]\.g_col\\?\[([0-9]+)\\?\]
# Make the pair pitch of 28.8 um a whole number of M5 tracks, leaving 8 um of
# rows between the 2 um row halos
export BRY_COLUMN_CHANNEL = 12.08
# Count 16 columns in bank 0 and 15 in bank 1, so the top level of channel 7
# is empty
export BRY_COLUMN_TILES = 62
# The 3,117 port pins lie on the top and bottom edges. Three VDD straps
# overlap the start of the channel rows by 0.012 um, where the grid step
# removes their vias to M2 (PDN-0195), and two VSS straps overlap the ends of
# tile pins by 0.02 um, where it places no via (PDN-0110). The next strap of
# each net still reaches every row and tile, as the supply check confirms.
endif

# Lay out bry_unpack_rbuf in 9 channels. On the 283 um die of the automatic
# placement the two halves of a RAM column stood 86 um apart on average and
# 200 um at most, so their shared write data nets crossed other tiles, where
# only M5 to M7 are free. The routability-driven placement ended with an
# overflow estimate of 660. The array is 9 x 32.64 = 293.76 um wide, so the
# die is 293.76 + 2 x 12 = 317.76 um wide and 178 um tall. The core is 44%
# utilized (23,923 um2 of cells and tiles before hold repair).
ifeq ($(BRY_UNIT),bry_unpack_rbuf)
export DIE_AREA = 0 0 317.76 178
export CORE_AREA = 2 2 315.76 176
# Take the bank from the FIFO index above u_bank and the half from the
# g_bank index below it
export BRY_COLUMN_PATTERN = g_bank\\?\[([01])\\?\]\.u_bank\W.*g_bank\\?\[([01])\\?\]\.g_col\\?\[([0-9]+)\\?\]
# Widen the channel past 11.5 um because the write and read addresses and
# enables of all 17 columns of a bank also run along it, and the hold buffers
# of the write data pins sit in it. The pair pitch of 32.64 um is a whole
# number of M5 tracks and leaves 11.92 um of rows between the row halos.
export BRY_COLUMN_CHANNEL = 15.92
# Count 17 columns in each bank, so the top two levels of channel 8 are empty
export BRY_COLUMN_TILES = 68
# The 3,124 port pins lie on the top and bottom edges, 192 port bits for each
# column. The four tiles of a column take the same port bits, so the even
# columns lie next to the bottom edge and the odd ones next to the top.
endif

# Lay out bry_replay_send with its eight fakeram7_256x256 tiles (33.25 um by
# 84 um, 523 signal pins on the west edge at a 0.144 um pitch) in two
# channels. The first attempt, on a 30% utilized die of 281 um with the
# automatic macro placement, was killed for memory in detailed routing at
# 19.0 GB. The two banks of a RAM column share their 256 write data bits and
# meet at one read multiplexer, so they face each other across a channel as
# the two halves of a pair. Channel p takes columns 2p and 2p + 1 in two
# levels. A channel takes 2 x 523 pins, so by the rule above it needs
# 1,046 / 36.5 = 28.7 um, and 28.54 um makes the pair pitch of 95.04 um a
# whole number of M5 tracks. The array is 2 x 95.04 = 190.08 um wide and
# 2 x 84 + 0.384 = 168.384 um tall, so the die is 214.08 um by 21.6 +
# 168.384 + 21.616 = 211.6 um, 45,301 um2 against 79,000 um2 before, of
# which the tiles take 22,344 um2.
ifeq ($(BRY_UNIT),bry_replay_send)
export DIE_AREA = 0 0 214.08 211.6
export CORE_AREA = 2 2 212.08 209.6
# Take the half from the bank index of the RAM wrapper
export BRY_COLUMN_PATTERN = g_bank\\?\[([01])\\?\]\.g_col\\?\[([0-9]+)\\?\]
export BRY_COLUMN_CHANNEL = 28.54
export BRY_COLUMN_TILES = 8
export BRY_COLUMN_LEVELS = 2
# The 2,101 port pins lie on the top and bottom edges, 256 bits of payload and
# of transmit row for each column
endif
