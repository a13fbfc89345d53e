# bry_reorder macro columns

# Size the channels from the tile pins. A fakeregfile_128x64 has its 210
# signal pins on its west edge, on M4 at a 0.144 um pitch. The columns stand
# in pairs facing each other across a channel (the left one mirrored, MY),
# and the pairs stand back to back, so a channel takes 2 x 210 = 420 pins.
# Each pin turns onto its own vertical track in the channel, on M3 or M5:
# 1 / 0.036 + 1 / 0.048 = 48.6 tracks per um, or 36.5 after the 25% that
# the platform holds back for global routing, so 420 / 36.5 = 11.5 um.
# The channel is 12.08 um, which makes the pair pitch of 28.8 um a whole
# number of M5 tracks and leaves 8 um of rows between the 2 um row halos.
#
# Channel p takes write columns 2p and 2p + 1 of both banks, in four levels
# from the bottom: bank0 column 2p, bank1 column 2p, bank0 column 2p + 1,
# bank1 column 2p + 1. The two tiles of a level are the two halves of one
# column (g_bank[0] on the left), so they share their 64 write data bits and
# their read data meets at one multiplexer in the channel. bank1 has 15
# columns, so the top level of channel 7 is empty.
set macro_width 8.36
set macro_height 33.6
set channel 12.08
set pair_pitch [expr {2 * $macro_width + $channel}]
set array_x 12.0
# Keep tile origins on the 0.048 um M4 grid so that their pins sit on tracks
set array_y 21.6
set levels 4

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set placed 0

# Place each tile from its RAM, half and column
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if {
    ![regexp {u_bank([01])\W.*g_bank\\?\[([01])\\?\]\.g_col\\?\[([0-9]+)\\?\]} $name \
      -> ram half column]
  } {
    error "bry_reorder macros: no column for $name"
  }

  set pair [expr {$column / 2}]
  set level [expr {2 * ($column % 2) + $ram}]
  set x [expr {$array_x + $pair * $pair_pitch}]
  if { $half == 0 } {
    set orient MY
  } else {
    set orient R0
    set x [expr {$x + $macro_width + $channel}]
  }
  set y [expr {$array_y + $level * $macro_height}]

  $inst setOrient $orient
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus LOCKED
  incr placed
}

# Check that every tile was placed
puts "bry_reorder macros: placed $placed tiles in $levels levels"
if { $placed != 62 } {
  error "bry_reorder macros: expected 62 tiles, found $placed"
}
