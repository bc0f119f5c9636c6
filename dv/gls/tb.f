-f rtl/macros.f
rtl/pkg/mcx_pkg.sv
dv/top/tb_top_if.sv
dv/top/tb_top_cover_pkg.sv
dv/top/tb_top_pkg.sv
dv/gls/tb_gls_reset_chk.sv
dv/gls/tb_gls_bind.sv
dv/top/tb_top.sv
