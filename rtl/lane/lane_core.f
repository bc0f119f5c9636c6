rtl/lane/mcx_chacha_pkg.sv
rtl/lane/mcx_aes_pipe.sv
rtl/lane/mcx_ghash_stream.sv
rtl/lane/mcx_ghash.sv
rtl/lane/mcx_key_slots.sv
rtl/lane/mcx_gcm_core.sv
rtl/lane/mcx_chacha_stage.sv
rtl/lane/mcx_chacha_gen.sv
