# SRAM macros in columns and in pairs of rows: the lower row of a pair is
# mirrored so that both pin edges face the channel between the rows, and the
# backs of two pairs face each other. The channel height is what the core
# height leaves after the macro rows.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr { [$core xMin] / double($dbu) }]
set core_y [expr { [$core yMin] / double($dbu) }]
set core_width [expr { [$core dx] / double($dbu) }]
set core_height [expr { [$core dy] / double($dbu) }]

# room for the pins and the ring to the core edge, and between the backs
set margin 40.0
set back_gap 20.0
set column_gap_min 20.0

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}
# neighbouring tiles of a word share a channel
set names {}
foreach inst $macros {
  lappend names [$inst getName]
}
set macros [lmap index [lsort -indices -dictionary $names] { lindex $macros $index }]

set macro_width 0.0
foreach inst $macros {
  set macro_width [expr { max($macro_width, [[$inst getMaster] getWidth] / double($dbu)) }]
}
set columns [expr { int(($core_width - 2 * $margin + $column_gap_min) / ($macro_width + $column_gap_min)) }]
set column_gap [expr { ($core_width - 2 * $margin - $columns * $macro_width) / max($columns - 1, 1) }]
set pairs [expr { ([llength $macros] + 2 * $columns - 1) / (2 * $columns) }]

# slot of each macro: down a column pair by pair, lower row first
set row_height [lrepeat [expr { 2 * $pairs }] 0.0]
set slots {}
foreach inst $macros {
  set index [llength $slots]
  set pair [expr { $index / (2 * $columns) }]
  set column [expr { ($index % (2 * $columns)) / 2 }]
  set row [expr { 2 * $pair + $index % 2 }]
  lappend slots [list $inst $row $column]
  set height [expr { [[$inst getMaster] getHeight] / double($dbu) }]
  lset row_height $row [expr { max([lindex $row_height $row], $height) }]
}

set rows_total [tcl::mathop::+ {*}$row_height]
set channel [expr { ($core_height - 2 * $margin - $rows_total - ($pairs - 1) * $back_gap) / $pairs }]
if { $columns < 1 || $channel < 50.0 } {
  error "macro_place: the core ($core_width x $core_height um) leaves no channel for [llength $macros] macros"
}
puts "macro_place: $columns columns, $pairs channels of [format %.1f $channel] um"

set row_y {}
set y [expr { $core_y + $margin }]
for { set row 0 } { $row < 2 * $pairs } { incr row } {
  lappend row_y $y
  set y [expr { $y + [lindex $row_height $row] + ($row % 2 == 0 ? $channel : $back_gap) }]
}

# a macro pin is reached only where a track of its layer crosses it, and
# the pins are not on the track pitch, so each pin edge is moved onto a
# track across it (at most half a pitch)
set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer Metal2]] getGridY]
set track_origin [lindex $tracks 0]
set track_step [expr { [lindex $tracks 1] - $track_origin }]

foreach slot $slots {
  lassign $slot inst row column
  set master [$inst getMaster]
  set height [$master getHeight]
  set pin_low $height
  set pin_high 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_low [expr { min($pin_low, [$box yMin]) }]
        set pin_high [expr { max($pin_high, [$box yMax]) }]
      }
    }
  }

  set x [expr { round(($core_x + $margin + $column * ($macro_width + $column_gap)) * $dbu) }]
  # lower rows sit on their channel, upper rows start at it
  if { $row % 2 == 0 } {
    set y [expr { round(([lindex $row_y $row] + [lindex $row_height $row]) * $dbu) - $height }]
    set orientation MX
    set pin_middle [expr { $y + $height - ($pin_low + $pin_high) / 2 }]
  } else {
    set y [expr { round([lindex $row_y $row] * $dbu) }]
    set orientation R0
    set pin_middle [expr { $y + ($pin_low + $pin_high) / 2 }]
  }
  set track [expr { $track_origin + round(double($pin_middle - $track_origin) / $track_step) * $track_step }]
  set y [expr { $y + $track - $pin_middle }]
  place_macro -macro_name [$inst getName] -location [list [expr { $x / double($dbu) }] [expr { $y / double($dbu) }]] \
    -orientation $orientation -exact
}
