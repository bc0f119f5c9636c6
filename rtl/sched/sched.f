rtl/sched/mcx_sched_pkg.sv
rtl/sched/mcx_sched_lists.sv
rtl/sched/mcx_token_bucket.sv
rtl/sched/mcx_drr_dir.sv
rtl/sched/mcx_drr.sv
rtl/sched/mcx_sched_retry.sv
rtl/sched/mcx_sched_flush.sv
rtl/sched/mcx_sched_hold.sv
rtl/sched/mcx_sched_park.sv
rtl/sched/mcx_dispatch_ctx.sv
rtl/sched/mcx_dispatch_lease_near.sv
rtl/sched/mcx_dispatch_decide.sv
rtl/sched/mcx_dispatch_handoff.sv
rtl/sched/mcx_dispatch.sv
rtl/sched/mcx_sched.sv
