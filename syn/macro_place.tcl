# SRAM macros in columns and in pairs of rows: the lower row of a pair is
# mirrored so that both rows have their pin edge on the channel between them,
# and the backs of two pairs face each other. The channel height is whatever
# the core height leaves after the macro rows.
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

foreach slot $slots {
  lassign $slot inst row column
  set height [expr { [[$inst getMaster] getHeight] / double($dbu) }]
  set x [expr { $core_x + $margin + $column * ($macro_width + $column_gap) }]
  # lower rows sit on their channel, upper rows start at it
  if { $row % 2 == 0 } {
    set y [expr { [lindex $row_y $row] + [lindex $row_height $row] - $height }]
    set orientation MX
  } else {
    set y [lindex $row_y $row]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}
