rtl/cmd/mcx_key_expand.sv
rtl/cmd/mcx_hpow.sv
