-f rtl/base.f
-f rtl/parser/parser.f
-f rtl/buf/buf.f
-f rtl/lookup/lookup.f
-f rtl/cache/cache.f
-f rtl/sched/sched.f
-f rtl/lane/lane_core.f
-f rtl/esp/esp.f
-f rtl/seq/seq.f
-f rtl/commit/commit.f
-f rtl/stats/stats.f
-f rtl/cmd/cmd.f
-f rtl/axi/axi.f
rtl/top/mcx_desc_merge.sv
rtl/top/mcx_event_merge.sv
rtl/top/mcx_admit_count.sv
rtl/top/mcx_inflight_return.sv
rtl/top/mcx_engine_status.sv
rtl/top/mcx_access_count.sv
rtl/top/mcx_top.sv
