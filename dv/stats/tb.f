-f rtl/base.f
-f rtl/macros.f
-f rtl/stats/stats.f
rtl/chk/mcx_valid_ready_chk.sv
rtl/chk/mcx_fifo_chk.sv
rtl/chk/mcx_common_bind.sv
rtl/chk/mcx_stats_chk.sv
rtl/chk/mcx_stats_life_chk.sv
rtl/chk/mcx_stats_event_chk.sv
rtl/chk/mcx_stats_bind.sv
dv/stats/tb_stats.sv
