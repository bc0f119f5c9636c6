rtl/stats/mcx_stats_rmw.sv
rtl/stats/mcx_stats_counters.sv
rtl/stats/mcx_stats_life_in.sv
rtl/stats/mcx_stats_summary.sv
rtl/stats/mcx_stats.sv
rtl/stats/mcx_event_wr.sv
