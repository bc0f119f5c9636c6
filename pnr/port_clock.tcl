# Port clock on the clock tree

# Keep the port clock at the arrival of the engine clock at the registers of the block, so the ports
# are timed against neighbours behind a tree like this one. The command is the router's own and comes
# from the caller.
if {![info exists ::env(PNR_PORT_CLOCK_TCL)]} {
  error "PNR_PORT_CLOCK_TCL is not set"
}
source $::env(PNR_PORT_CLOCK_TCL)
