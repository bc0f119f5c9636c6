# Reset back into timing

set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  puts "Reset port timed again"
  unset_path_exceptions -from $reset_ports
}
