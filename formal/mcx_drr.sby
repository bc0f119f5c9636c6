[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 34

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top mcx_drr_formal mcx_pkg.sv mcx_sched_pkg.sv mcx_ffs_from.sv mcx_drr_dir.sv mcx_drr_formal.sv
prep -top mcx_drr_formal

[files]
rtl/pkg/mcx_pkg.sv
rtl/sched/mcx_sched_pkg.sv
rtl/common/mcx_ffs_from.sv
rtl/sched/mcx_drr_dir.sv
formal/mcx_drr_formal.sv
