# Macro columns

# Read the column settings of the unit
foreach setting {BRY_COLUMN_PATTERN BRY_COLUMN_CHANNEL BRY_COLUMN_TILES BRY_COLUMN_ORIGIN} {
  if { ![info exists ::env($setting)] || $::env($setting) eq "" } {
    error "column macros: $setting is not set for $::env(DESIGN_NAME)"
  }
}
set pattern $::env(BRY_COLUMN_PATTERN)
set channel $::env(BRY_COLUMN_CHANNEL)
set tiles $::env(BRY_COLUMN_TILES)
lassign $::env(BRY_COLUMN_ORIGIN) array_x array_y

# Read a setting that the unit may leave unset
proc optional_setting { setting default } {
  if { [info exists ::env($setting)] && $::env($setting) ne "" } {
    return $::env($setting)
  }
  return $default
}

# A pattern of two groups (half, column) places a RAM of one bank
if { [catch {regexp -about $pattern} about] || [lindex $about 0] ni {2 3} } {
  error "column macros: BRY_COLUMN_PATTERN needs three groups (bank, half, column) or two (half, column)"
}
set banks [expr {[lindex $about 0] - 1}]
set fields [expr {$banks == 1 ? {half column} : {bank half column}}]
if { ![string is double -strict $channel] || ![string is integer -strict $tiles] } {
  error "column macros: BRY_COLUMN_CHANNEL '$channel' or BRY_COLUMN_TILES '$tiles' is no number"
}
if { [llength $::env(BRY_COLUMN_ORIGIN)] != 2 || ![string is double -strict $array_x] || \
  ![string is double -strict $array_y] } {
  error "column macros: BRY_COLUMN_ORIGIN '$::env(BRY_COLUMN_ORIGIN)' is not two numbers"
}
# Each pair of columns stacks its levels from the bottom: every bank of its
# first column, then every bank of the next
set levels [optional_setting BRY_COLUMN_LEVELS 4]
if { ![string is integer -strict $levels] || $levels < $banks || $levels % $banks != 0 } {
  error "column macros: BRY_COLUMN_LEVELS '$levels' is no multiple of the $banks banks"
}
set columns_per_pair [expr {$levels / $banks}]

# Leave a gap between levels, so that the lowest pin of a tile does not sit
# next to the outline of the tile below it
set gap [optional_setting BRY_COLUMN_GAP 0]
if { ![string is double -strict $gap] || $gap < 0 } {
  error "column macros: BRY_COLUMN_GAP '$gap' is no length"
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set master ""
set taken [dict create]
set placed 0

# Place each tile from its bank, half and column
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  set bank 0
  if { ![regexp -- $pattern $name -> {*}$fields] } {
    error "column macros: no column for $name"
  }

  # Take the pitch from the first tile, as every tile must share its outline
  if { $master eq "" } {
    set master [[$inst getMaster] getName]
    set macro_width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
    set macro_height [expr {double([[$inst getMaster] getHeight]) / $dbu}]
    set pair_pitch [expr {2 * $macro_width + $channel}]
  } elseif { [[$inst getMaster] getName] ne $master } {
    error "column macros: $name is a [[$inst getMaster] getName], the other tiles are $master"
  }
  set key "$bank $half $column"
  if { [dict exists $taken $key] } {
    error "column macros: $name and [dict get $taken $key] both match bank, half and column $key"
  }
  dict set taken $key $name

  set pair [expr {$column / $columns_per_pair}]
  set level [expr {$banks * ($column % $columns_per_pair) + $bank}]
  set x [expr {$array_x + $pair * $pair_pitch}]
  if { $half == 0 } {
    set orient MY
  } else {
    set orient R0
    set x [expr {$x + $macro_width + $channel}]
  }
  set y [expr {$array_y + $level * ($macro_height + $gap)}]

  $inst setOrient $orient
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus LOCKED
  incr placed
}

# Check that every tile was placed
puts "column macros: placed $placed $master tiles of $::env(DESIGN_NAME) in $levels levels $gap um apart"
if { $placed != $tiles } {
  error "column macros: expected $tiles tiles in $::env(DESIGN_NAME), found $placed"
}
