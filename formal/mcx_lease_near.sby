[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top mcx_lease_near_formal mcx_pkg.sv mcx_sched_pkg.sv mcx_dispatch_lease_near.sv mcx_lease_near_formal.sv
prep -top mcx_lease_near_formal

[files]
rtl/pkg/mcx_pkg.sv
rtl/sched/mcx_sched_pkg.sv
rtl/sched/mcx_dispatch_lease_near.sv
formal/mcx_lease_near_formal.sv
