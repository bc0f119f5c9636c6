-f rtl/base.f
-f rtl/macros.f
rtl/esp/mcx_esp_hdr.sv
-f rtl/sched/sched.f
rtl/chk/mcx_valid_ready_chk.sv
rtl/chk/mcx_fifo_chk.sv
rtl/chk/mcx_common_bind.sv
rtl/chk/mcx_drr_chk.sv
rtl/chk/mcx_sched_chk.sv
rtl/chk/mcx_sched_debt_chk.sv
rtl/chk/mcx_sched_hold_chk.sv
rtl/chk/mcx_sched_lease_near_chk.sv
rtl/chk/mcx_sched_park_chk.sv
rtl/chk/mcx_isolation_chk_pkg.sv
rtl/chk/mcx_isolation_chk.sv
rtl/chk/mcx_sched_bind.sv
dv/sched/tb_sched.sv
