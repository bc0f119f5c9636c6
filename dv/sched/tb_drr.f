-f rtl/base.f
rtl/sched/mcx_sched_pkg.sv
rtl/sched/mcx_token_bucket.sv
rtl/sched/mcx_drr_dir.sv
rtl/sched/mcx_drr.sv
rtl/chk/mcx_valid_ready_chk.sv
rtl/chk/mcx_drr_chk.sv
rtl/chk/mcx_sched_chk.sv
rtl/chk/mcx_sched_debt_chk.sv
rtl/chk/mcx_sched_hold_chk.sv
rtl/chk/mcx_sched_lease_near_chk.sv
rtl/chk/mcx_sched_park_chk.sv
rtl/chk/mcx_isolation_chk_pkg.sv
rtl/chk/mcx_isolation_chk.sv
rtl/chk/mcx_sched_bind.sv
dv/sched/tb_drr_growth.sv
dv/sched/tb_drr_two_way.sv
dv/sched/tb_drr_debt.sv
