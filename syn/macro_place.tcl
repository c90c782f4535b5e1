# SRAM macros in columns and in pairs of rows: the lower row of a pair is
# mirrored so that both pin edges face the channel between the rows, and the
# backs of two pairs face each other. The channel height is what the core
# height leaves after the macro rows.
#
# A unit with edge channels shifts the pairing by one row, so the bottom and
# top rows face channels on the core edge and the ports can use every side.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr { [$core xMin] / double($dbu) }]
set core_y [expr { [$core yMin] / double($dbu) }]
set core_width [expr { [$core dx] / double($dbu) }]
set core_height [expr { [$core dy] / double($dbu) }]

proc unit_setting { name default } {
  if { [info exists ::env($name)] && $::env($name) ne "" } {
    return $::env($name)
  }
  return $default
}

# room for the pins and the ring to the core edge, and between the backs
set margin [unit_setting SEY_MACRO_MARGIN 40.0]
set back_gap [unit_setting SEY_MACRO_BACK_GAP 20.0]
set edge_channels [unit_setting SEY_MACRO_EDGE_CHANNELS 0]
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

# rows facing each channel, lower row first
set channel_rows {}
if { $edge_channels } {
  lappend channel_rows 0
  for { set row 1 } { $row < 2 * $pairs - 1 } { incr row 2 } {
    lappend channel_rows [list $row [expr { $row + 1 }]]
  }
  lappend channel_rows [expr { 2 * $pairs - 1 }]
} else {
  for { set row 0 } { $row < 2 * $pairs } { incr row 2 } {
    lappend channel_rows [list $row [expr { $row + 1 }]]
  }
}

# slot of each macro: channel by channel, down a column before the next
set row_height [lrepeat [expr { 2 * $pairs }] 0.0]
set slots {}
set queue $macros
foreach rows $channel_rows {
  for { set column 0 } { $column < $columns } { incr column } {
    foreach row $rows {
      if { [llength $queue] == 0 } {
        break
      }
      set queue [lassign $queue inst]
      lappend slots [list $inst $row $column]
      set height [expr { [[$inst getMaster] getHeight] / double($dbu) }]
      lset row_height $row [expr { max([lindex $row_height $row], $height) }]
    }
  }
}

set rows_total [tcl::mathop::+ {*}$row_height]
if { $edge_channels } {
  set channels [expr { $pairs + 1 }]
  set channel [expr { ($core_height - $rows_total - $pairs * $back_gap) / $channels }]
} else {
  set channels $pairs
  set channel [expr { ($core_height - 2 * $margin - $rows_total - ($pairs - 1) * $back_gap) / $pairs }]
}
if { $columns < 1 || $channel < 50.0 } {
  error "macro_place: the core ($core_width x $core_height um) leaves no channel for [llength $macros] macros"
}
puts "macro_place: $columns columns, $channels channels of [format %.1f $channel] um"

# a row faces up when the channel above it is its own
set row_y {}
set faces_up {}
set y [expr { $core_y + ($edge_channels ? $channel : $margin) }]
for { set row 0 } { $row < 2 * $pairs } { incr row } {
  lappend row_y $y
  set up [expr { ($row % 2 == 0) != $edge_channels }]
  lappend faces_up $up
  set y [expr { $y + [lindex $row_height $row] + ($up ? $channel : $back_gap) }]
}

# a macro pin is reached only where a track of its layer crosses it, and
# the pins are not on the track pitch, so each pin edge is moved onto a
# track across it (at most half a pitch)
set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer Metal2]] getGridY]
set track_origin [lindex $tracks 0]
set track_step [expr { [lindex $tracks 1] - $track_origin }]
set grid [[ord::get_db_tech] getManufacturingGrid]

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
  # a row facing up sits on its channel, a row facing down starts at it
  if { [lindex $faces_up $row] } {
    set y [expr { round(([lindex $row_y $row] + [lindex $row_height $row]) * $dbu) - $height }]
    set orientation MX
    set pin_middle [expr { $y + $height - ($pin_low + $pin_high) / 2 }]
  } else {
    set y [expr { round([lindex $row_y $row] * $dbu) }]
    set orientation R0
    set pin_middle [expr { $y + ($pin_low + $pin_high) / 2 }]
  }
  set track [expr { $track_origin + round(double($pin_middle - $track_origin) / $track_step) * $track_step }]
  # the column gap and the pin middle need not fall on the manufacturing grid, and an off-grid
  # origin puts every pin shape off it
  set y [expr { $y + $track - $pin_middle }]
  set x [expr { round(double($x) / $grid) * $grid }]
  set y [expr { round(double($y) / $grid) * $grid }]
  place_macro -macro_name [$inst getName] -location [list [expr { $x / double($dbu) }] [expr { $y / double($dbu) }]] \
    -orientation $orientation -exact
}
