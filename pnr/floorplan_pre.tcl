# Floorplan size and reset before placement

# Give a small block a fixed core, because the power grid needs room for its straps, a macro must
# fit with its halo and a few rows beside it, and the pins need about 30 per um of core side
set pin_count [llength [[ord::get_db_block] getBTerms]]
set minimum_core [expr {max(16.0, $pin_count / 30.0)}]
set cell_area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set cell_area [expr {$cell_area + $width * $height}]
  if {[$master getType] eq "BLOCK"} {
    set minimum_core [expr {max($minimum_core, max($width, $height) + 12.0)}]
  }
}
set core_side [expr {sqrt($cell_area * 100.0 / $::env(CORE_UTILIZATION))}]
puts [format "Cell area %.1f um2, core side %.1f um" $cell_area $core_side]
if {$core_side < $minimum_core} {
  set margin $::env(CORE_MARGIN)
  set die_side [expr {$minimum_core + 2 * $margin}]
  set ::env(DIE_AREA) "0 0 $die_side $die_side"
  set ::env(CORE_AREA) "$margin $margin [expr {$die_side - $margin}] [expr {$die_side - $margin}]"
  unset ::env(CORE_UTILIZATION)
  puts "Core raised to $minimum_core um"
}

# The reset port drives every register through one unbuffered net until placement repairs it, so
# its paths are left out of the floorplan's timing repair and put back before the SDC is written.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  puts "Reset port excluded from timing until placement"
  set_false_path -from $reset_ports
}
