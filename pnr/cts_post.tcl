# Timing repair after the clock tree

# Time the ports from a register of the built tree
source [file join [file dirname [info script]] port_reference.tcl]

# The flow's repair stops adding hold buffers at a fifth of the cell count, which a small block
# with many ports reaches before its input paths meet hold, so it runs here without that limit.
estimate_parasitics -placement
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
