-f rtl/base.f
-f rtl/chk.f
-f rtl/lane/lane_core.f
-f rtl/esp/esp.f
rtl/chk/mcx_gcm_core_chk.sv
rtl/chk/mcx_lane_core_chk.sv
rtl/chk/mcx_chacha_gen_chk.sv
rtl/chk/mcx_chacha_core_chk.sv
rtl/chk/mcx_poly1305_chk.sv
rtl/chk/mcx_esp_chk.sv
dv/esp/tb_esp_lane.sv
