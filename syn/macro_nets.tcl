# The repairs after global routing leave the nets on SRAM macro pins alone,
# because a repeater that they put at a macro pin lies on the macro, where the
# incremental global route finds no path and aborts (GRT-0183). The placement
# and clock-tree repairs still buffer these nets. The nets are freed after the
# timing repair, so that the antenna repair can put diodes on them.
proc macro_nets_hold { hold } {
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
  puts "macro_nets: [expr { $hold ? "held" : "freed" }] the nets on $count macro pins"
}

macro_nets_hold 1
rename repair_timing_helper repair_timing_helper_all_nets
proc repair_timing_helper { args } {
  repair_timing_helper_all_nets {*}$args
  macro_nets_hold 0
}
