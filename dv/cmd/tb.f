-f rtl/base.f
-f rtl/macros.f
-f rtl/chk.f
-f rtl/cmd/cmd.f
-f rtl/axi/axi.f
rtl/chk/mcx_axi_chk.sv
rtl/chk/mcx_cmd_chk.sv
dv/common/tb_common_pkg.sv
dv/axi/tb_axi_mem.sv
dv/cmd/tb_cmd_mgr.sv
