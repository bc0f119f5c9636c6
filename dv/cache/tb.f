-f rtl/base.f
-f rtl/macros.f
-f rtl/chk.f
-f rtl/cache/cache.f
-f rtl/seq/seq.f
rtl/chk/mcx_cache_chk.sv
rtl/chk/mcx_cache_fill_chk.sv
rtl/chk/mcx_cache_blocked_chk.sv
rtl/chk/mcx_cache_miss_chk.sv
rtl/chk/mcx_cache_bind.sv
rtl/chk/mcx_seq_chk.sv
dv/seq/tb_seq_bind.sv
dv/cache/tb_cache_env.sv
dv/cache/tb_mcx_sa_cache.sv
