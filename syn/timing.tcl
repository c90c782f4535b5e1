# worst slack at every corner: of the routed layout with extracted parasitics
# when there is one, else of the synthesized netlist with ideal clocks and no
# wires, after the resizer has replaced the synthesis buffers with its own
# trees built to the SDC's fanout, slew and capacitance limits
source $::env(SCRIPTS_DIR)/load.tcl
if {[file exists $::env(RESULTS_DIR)/6_final.odb]} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]

  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {[$net getSigType] ni {POWER GROUND} && $pins > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts "routing: $unrouted signal nets with more than one pin and no routed wire"
  check_antennas
} else {
  load_design 1_synth.odb 1_synth.sdc
  remove_buffers
  # without -pre_placement the resizer splits a net by pin location, and with
  # every cell unplaced it leaves high-fanout nets as they are
  repair_design -pre_placement
  puts "timing: [sta::network_leaf_instance_count] cells after buffering"
}

foreach corner $::env(CORNERS) {
  puts [format "timing: %s corner, worst setup slack %.3f ns, worst hold slack %.3f ns" $corner \
    [sta::worst_slack -max -corner $corner] [sta::worst_slack -min -corner $corner]]
}
report_checks -path_delay max -corner slow -fields {fanout slew} -digits 2
report_checks -path_delay min -corner fast -fields {fanout slew} -digits 2

# crossing paths between the core and the receive clocks, bounded by the SDC
set rx_clocks [get_clocks -quiet clk_rx_*]
if {[llength $rx_clocks] > 0} {
  set core [get_clocks clk_core]
  foreach corner $::env(CORNERS) {
    foreach {name from to} [list "rx to core" $rx_clocks $core "core to rx" $core $rx_clocks] {
      set slack {}
      set endpoints 0
      foreach delay {max min} {
        set paths [find_timing_paths -path_delay $delay -from $from -to $to -corner $corner \
          -group_path_count 100000 -endpoint_path_count 1]
        if {[llength $paths] == 0} {
          error "timing: no $name path at the $corner corner"
        }
        set worst [get_property [lindex $paths 0] slack]
        foreach path $paths {
          set worst [expr {min($worst, [get_property $path slack])}]
        }
        lappend slack $worst
        if {$delay eq "max"} {
          set endpoints [llength $paths]
        }
      }
      puts [format "timing: %s corner, crossing %s, %d endpoints, worst max-delay slack %.3f ns, worst min-delay slack %.3f ns" \
        $corner $name $endpoints {*}$slack]
    }
  }
  report_checks -path_delay max -from $rx_clocks -to $core -corner slow -fields {fanout slew} -digits 2
  report_checks -path_delay max -from $core -to $rx_clocks -corner slow -fields {fanout slew} -digits 2
}
