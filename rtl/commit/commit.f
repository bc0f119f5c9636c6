rtl/commit/mcx_commit_pkg.sv
rtl/commit/mcx_commit_hold.sv
rtl/commit/mcx_commit_pool.sv
rtl/commit/mcx_commit_lanes.sv
rtl/commit/mcx_commit_pick.sv
rtl/commit/mcx_commit_finish.sv
rtl/commit/mcx_commit_link.sv
rtl/commit/mcx_commit_tags.sv
rtl/commit/mcx_commit_decide.sv
rtl/commit/mcx_commit_unsent.sv
rtl/commit/mcx_commit.sv
rtl/commit/mcx_egress_queue.sv
rtl/commit/mcx_egress_rd.sv
rtl/commit/mcx_egress.sv
