# Routed timing repair in laypnr

# Repair on extracted wires, route the changed nets and extract again, and take back rounds that
# lose
repair_routed_timing -extract_args [list -ext_model_file $::env(RCX_RULES)]
