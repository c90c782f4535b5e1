# The repair after global routing leaves the nets on SRAM macro pins alone,
# because a repeater that it puts at a macro pin lies on the macro, where the
# incremental global route finds no path and aborts (GRT-0183). The placement
# and clock-tree repairs still buffer these nets. Sourced before global routing
# to hold the nets and after it to free them.
set hold [expr { ![info exists ::macro_nets_held] }]
set count 0
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if { $net ne "NULL" && [$net getSigType] ni {POWER GROUND} } {
      $net setDoNotTouch $hold
      incr count
    }
  }
}
if { $hold } {
  set ::macro_nets_held 1
} else {
  unset ::macro_nets_held
}
puts "macro_nets: [expr { $hold ? "held" : "freed" }] the nets on $count macro pins"
