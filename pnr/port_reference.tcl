# Port delays from a register clock pin

# Every data port is timed from the arrival of the engine clock at one register of the block
# (-reference_pin), which stands for a neighbouring register behind a tree like this one. Each
# corner then takes its own tree delay. A source latency on the port clock is one figure for both
# corners, so hold at the ports would carry the difference between the fast and the slow tree.
set clock_sources [get_ports -quiet clk]
if {[llength $clock_sources] == 0} {
  puts "Port reference: no clock port, the port clock stays as in the SDC"
  return
}

# Pick the register of median arrival, or the clock port if the block has no register
set register_pins [all_registers -clock_pins]
if {[llength $register_pins] > 0} {
  set arrivals {}
  foreach pin $register_pins {
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival eq ""} {
      set arrival 0.0
    }
    lappend arrivals [list $arrival $pin]
  }
  set arrivals [lsort -real -index 0 $arrivals]
  set median [lindex $arrivals [expr {[llength $arrivals] / 2}]]
  set ::port_reference_pin [lindex $median 1]
  puts [format "Port reference: %s at %.1f ps, registers from %.1f to %.1f ps" \
    [get_full_name $::port_reference_pin] [lindex $median 0] \
    [lindex $arrivals 0 0] [lindex $arrivals end 0]]
} else {
  set ::port_reference_pin $clock_sources
  puts "Port reference: no register, the clock port"
}

# Write the port delays of the SDC, take them off the ports and set them again on the engine clock
# from that pin
set sdc_file [file join $::env(OBJECTS_DIR) port_reference.sdc]
write_sdc -no_timestamp $sdc_file
set channel [open $sdc_file r]
set port_lines {}
set port_clocks {}
while {[gets $channel line] >= 0} {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  if {![regexp {\-clock \[get_clocks \{(clk|clk_ports)\}\]} $line match clock_name]} {
    close $channel
    error "Port reference: port delay on another clock: $line"
  }
  lappend port_clocks $clock_name
  regsub {\-clock \[get_clocks \{clk_ports\}\]} $line {-clock [get_clocks {clk}]} line
  regsub { \-reference_pin \[get_(pins|ports) \{[^\}]*\}\]} $line {} line
  regsub {^(set_\S+_delay) } $line {\1 -reference_pin $::port_reference_pin } line
  lappend port_lines $line
}
close $channel
set data_inputs [delete_from_list [all_inputs] $clock_sources]
if {[llength $port_lines] == 0 && [llength $data_inputs] > 0} {
  error "Port reference: no port delay found in $sdc_file"
}
foreach clock_name [lsort -unique $port_clocks] {
  if {[llength $data_inputs] > 0} {
    unset_input_delay -clock [get_clocks $clock_name] $data_inputs
  }
  if {[llength [all_outputs]] > 0} {
    unset_output_delay -clock [get_clocks $clock_name] [all_outputs]
  }
}
foreach line $port_lines {
  eval $line
}
puts "Port reference: [llength $port_lines] port delays set"
