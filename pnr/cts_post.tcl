# Hold repair after the clock tree

# The flow's repair stops adding hold buffers at a fifth of the cell count, which a small block
# with many ports reaches before its input paths meet hold, so repair again without that limit.
source [file join [file dirname [info script]] port_clock.tcl]
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
