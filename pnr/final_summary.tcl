# Block summary by corner

set summary_file $::env(REPORTS_DIR)/6_block_summary.txt
set summary [open $summary_file w]
puts $summary "block $::env(DESIGN_NICKNAME)"
puts $summary "top $::env(DESIGN_NAME)"

# Write the worst path of one corner and check type
proc write_worst {channel corner check} {
  set delay [expr {$check eq "setup" ? "max" : "min"}]
  set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    puts $channel "path $corner $check none"
    return
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $channel [format "path %s %s %.1f %s %s" $corner $check $slack $start $end]
}

# Time each corner with the extracted wires
foreach corner $::env(CORNERS) {
  foreach check {setup hold} {
    write_worst $summary $corner $check
  }
}

# Count signal nets without wires
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted"
puts $summary "instances [llength [$block getInsts]]"
puts $summary "end"
close $summary
puts "Block summary written to $summary_file"
