# one constraint file for the top and for every unit wrapper: the core clock is
# clk_core_i at the top and clk_i on a wrapper, the link clocks are rx_clk_i
current_design $::env(DESIGN_NAME)

set core_period 12.5
set rx_period 12.5
set input_max 4.0
set input_min 1.0
set output_max 4.0
set output_min 1.0

create_clock -name clk_core -period $core_period [get_ports -quiet {clk_core_i clk_i}]

# clocks are named by link index, not by the order that get_ports returns
# (highest bit first), so that each link's ports refer to its own clock
set rx_clocks {}
set rx_ports {}
for {set link 0} {[llength [get_ports -quiet "rx_clk_i\[$link\]"]] > 0} {incr link} {
  lappend rx_ports [get_ports "rx_clk_i\[$link\]"]
}
if {[llength $rx_ports] == 0} {
  set rx_ports [get_ports -quiet rx_clk_i]
}
foreach port $rx_ports {
  set name "clk_rx_[llength $rx_clocks]"
  create_clock -name $name -period $rx_period $port
  lappend rx_clocks $name
}

# The recovered clocks are asynchronous to the core and to each other, and the
# receive sides reach the core only through the FIFO's Gray pointers and
# synchronizers. Paths between two receive clocks are cut. Every path between a
# receive clock and the core is bounded instead as a data path, without clock
# latency, so that the skew of a Gray pointer's bits stays far below a cycle and
# the latency budget of the trigger path holds with the crossing delay added.
set crossing_max 6.0
if {[llength $rx_clocks] > 1} {
  set rx_groups {}
  foreach rx $rx_clocks {
    lappend rx_groups -group [get_clocks $rx]
  }
  set_clock_groups -asynchronous {*}$rx_groups
}
foreach rx $rx_clocks {
  foreach {from to} [list $rx clk_core clk_core $rx] {
    set_max_delay $crossing_max -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
    set_min_delay 0 -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
  }
}

# design rule limits for the resizer at every step, before placement too.
# They repeat the Liberty defaults, which are the last points of the cell
# tables, so that no slew or load is extrapolated.
set_max_fanout 8 [current_design]
set_max_transition 2.5 [current_design]
set_max_capacitance 0.3 [current_design]

# link ports, each on its own recovered clock
set link_names {}
for {set link 0} {$link < [llength $rx_clocks]} {incr link} {
  set ports {}
  foreach pattern [list "rx_dv_i\[$link\]" "rx_er_i\[$link\]" "rx_sd_i\[$link\]" "rx_rst_ni\[$link\]"] {
    lappend ports {*}[get_ports -quiet $pattern]
  }
  for {set bit 0} {$bit < 16} {incr bit} {
    lappend ports {*}[get_ports -quiet "rx_data_i\[[expr {16 * $link + $bit}]\]"]
  }
  if {[llength $rx_clocks] == 1} {
    set ports [get_ports -quiet {rx_dv_i* rx_er_i* rx_sd_i* rx_rst_ni* rx_data_i*}]
  }
  set_input_delay -max $input_max -clock [lindex $rx_clocks $link] $ports
  set_input_delay -min $input_min -clock [lindex $rx_clocks $link] $ports
  foreach port $ports {
    lappend link_names [get_full_name $port]
  }
}

# every other input and every output on the core clock
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $link_names [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}
set_input_delay -max $input_max -clock clk_core $core_inputs
set_input_delay -min $input_min -clock clk_core $core_inputs
set_output_delay -max $output_max -clock clk_core [all_outputs]
set_output_delay -min $output_min -clock clk_core [all_outputs]

# the top synchronizes its resets and the I2C pins inside, and the address pins
# are static; a wrapper's rst_ni is already synchronous and stays timed
set_false_path -from [get_ports -quiet {rst_core_ni rx_rst_ni* i2c_scl_i i2c_sda_i i2c_addr_i*}]
