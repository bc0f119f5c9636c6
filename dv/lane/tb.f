-f rtl/base.f
-f rtl/chk.f
-f rtl/lane/lane_core.f
-f rtl/cmd/crypto.f
rtl/chk/mcx_gcm_core_chk.sv
dv/lane/tb_lane_pkg.sv
dv/lane/tb_gcm_core.sv
dv/lane/tb_key_hpow.sv
