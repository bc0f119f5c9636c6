-f rtl/macros.f
-f rtl/mcx_top.f
-f rtl/chk_top.f
dv/top/tb_top_if.sv
dv/top/tb_top_cover_pkg.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top.sv
dv/top/tb_top_lanes.sv
dv/top/tb_top_latency_probe.sv
