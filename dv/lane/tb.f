-f rtl/base.f
-f rtl/chk.f
-f rtl/lane/lane_core.f
-f rtl/cmd/crypto.f
rtl/chk/mcx_gcm_core_chk.sv
rtl/chk/mcx_lane_core_chk.sv
rtl/chk/mcx_chacha_gen_chk.sv
rtl/chk/mcx_chacha_core_chk.sv
rtl/chk/mcx_poly1305_chk.sv
dv/lane/tb_lane_pkg.sv
dv/lane/tb_gcm_core.sv
dv/lane/tb_key_hpow.sv
dv/lane/tb_chacha_gen.sv
dv/lane/tb_lane_core.sv
dv/lane/tb_chacha_core.sv
dv/lane/tb_poly1305.sv
