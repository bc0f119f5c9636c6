-f rtl/base.f
-f rtl/macros.f
-f rtl/commit/commit.f
rtl/chk/mcx_valid_ready_chk.sv
rtl/chk/mcx_fifo_chk.sv
rtl/chk/mcx_common_bind.sv
rtl/chk/mcx_commit_chk.sv
rtl/chk/mcx_egress_chk.sv
dv/commit/tb_commit.sv
