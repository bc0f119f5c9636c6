rtl/lane/mcx_chacha_pkg.sv
rtl/lane/mcx_aes_pipe.sv
rtl/lane/mcx_ghash_stream.sv
rtl/lane/mcx_ghash.sv
rtl/lane/mcx_key_slots.sv
rtl/lane/mcx_gcm_core.sv
rtl/lane/mcx_chacha_stage.sv
rtl/lane/mcx_chacha_gen.sv
rtl/lane/mcx_poly_pkg.sv
rtl/lane/mcx_poly_add.sv
rtl/lane/mcx_poly_times5.sv
rtl/lane/mcx_poly_csa.sv
rtl/lane/mcx_poly_mul.sv
rtl/lane/mcx_poly_pow.sv
rtl/lane/mcx_poly_final.sv
rtl/lane/mcx_poly1305.sv
rtl/lane/mcx_chacha_slots.sv
rtl/lane/mcx_chacha_stream.sv
rtl/lane/mcx_poly_feed.sv
rtl/lane/mcx_chacha_core.sv
rtl/lane/mcx_lane_core.sv
