rtl/commit/mcx_commit_pkg.sv
rtl/commit/mcx_commit_hold.sv
rtl/commit/mcx_commit_pool.sv
rtl/commit/mcx_commit_lanes.sv
rtl/commit/mcx_commit_pick.sv
rtl/commit/mcx_commit_finish.sv
rtl/commit/mcx_commit.sv
rtl/commit/mcx_egress_queue.sv
rtl/commit/mcx_egress_rd.sv
rtl/commit/mcx_egress.sv
