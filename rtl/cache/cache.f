rtl/cache/mcx_cache_pkg.sv
rtl/cache/mcx_cache_tags.sv
rtl/cache/mcx_cache_blocked.sv
rtl/cache/mcx_cache_skid.sv
rtl/cache/mcx_ctx_array.sv
rtl/cache/mcx_cache_wb.sv
rtl/cache/mcx_cache_event.sv
rtl/cache/mcx_fill_buffer.sv
rtl/cache/mcx_mshr.sv
rtl/cache/mcx_cache_cmd.sv
rtl/cache/mcx_cache_decide.sv
rtl/cache/mcx_cache_tenants.sv
rtl/cache/mcx_cache_read.sv
rtl/cache/mcx_sa_cache.sv
