# Timing repair on the routed wires

# Repair only where the extracted wires miss setup or hold, so a block that meets keeps its routing.
# Global routing estimates can leave a few picoseconds of hold open behind a skewed tree
# (mcx_ctx_array). The repair command is the router's own and comes from the caller.
if {![info exists ::env(PNR_ROUTED_REPAIR_TCL)]} {
  error "PNR_ROUTED_REPAIR_TCL is not set"
}
extract_parasitics -ext_model_file $::env(RCX_RULES)
set routed_setup [worst_slack -max]
set routed_hold [worst_slack -min]
puts [format "Routed slack: setup %.1f ps, hold %.1f ps" $routed_setup $routed_hold]
if {$routed_setup >= 0 && $routed_hold >= 0} {
  puts "Routed timing met, no repair"
  return
}
source $::env(PNR_ROUTED_REPAIR_TCL)
puts [format "Routed slack after repair: setup %.1f ps, hold %.1f ps" [worst_slack -max] \
  [worst_slack -min]]
