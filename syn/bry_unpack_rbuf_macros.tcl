# bry_unpack_rbuf macro columns

# Size the channels from the tile pins. A fakeregfile_128x64 has its 210
# signal pins on its west edge, on M4 at a 0.144 um pitch. The two halves of
# one RAM column stand facing each other across a channel (the left one
# mirrored, MY), so a channel takes 2 x 210 = 420 pins. Each pin needs its
# own vertical track in the channel, on M3 or M5, at 36.5 tracks per um after
# the 25% that the platform holds back for global routing, so 420 / 36.5 =
# 11.5 um. The channel is 15.92 um, because the write and read addresses and
# enables of all 17 columns of a bank also run along the channels, and the
# hold buffers of the write data pins sit in them. It makes the pair pitch of
# 32.64 um a whole number of M5 tracks and leaves 11.92 um of rows between
# the 2 um row halos.
#
# Channel p takes columns 2p and 2p + 1 of both FIFO banks, in four levels
# from the bottom: bank0 column 2p, bank1 column 2p, bank0 column 2p + 1,
# bank1 column 2p + 1. The two tiles of a level share their 64 write data
# pins at the same heights, and their read data meets at one multiplexer in
# the channel. The four tiles of a column take the same 192 port bits, so the
# even columns lie next to the bottom edge and the odd ones next to the top.
# There are 17 columns, so the top two levels of channel 8 are empty.
set macro_width 8.36
set macro_height 33.6
set channel 15.92
set pair_pitch [expr {2 * $macro_width + $channel}]
set array_x 12.0
# Keep tile origins on the 0.048 um M4 grid so that their pins sit on tracks
set array_y 21.6
set levels 4

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set placed 0

# Place each tile from its FIFO bank, half and column
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if {
    ![regexp {g_bank\\?\[([01])\\?\]\.u_bank\W.*g_bank\\?\[([01])\\?\]\.g_col\\?\[([0-9]+)\\?\]} \
      $name -> fifo half column]
  } {
    error "bry_unpack_rbuf macros: no column for $name"
  }

  set pair [expr {$column / 2}]
  set level [expr {2 * ($column % 2) + $fifo}]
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
puts "bry_unpack_rbuf macros: placed $placed tiles in $levels levels"
if { $placed != 68 } {
  error "bry_unpack_rbuf macros: expected 68 tiles, found $placed"
}
