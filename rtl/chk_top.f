-f rtl/chk.f
rtl/chk/mcx_axi_chk.sv
rtl/chk/mcx_buf_chk.sv
rtl/chk/mcx_buf_admission_chk.sv
rtl/chk/mcx_buf_pages_chk.sv
rtl/chk/mcx_buf_writers_chk.sv
rtl/chk/mcx_buf_ingress_chk.sv
rtl/chk/mcx_xbar_chk.sv
rtl/chk/mcx_buf_bind.sv
rtl/chk/mcx_cache_chk.sv
rtl/chk/mcx_cache_fill_chk.sv
rtl/chk/mcx_cache_blocked_chk.sv
rtl/chk/mcx_cache_miss_chk.sv
rtl/chk/mcx_cache_bind.sv
rtl/chk/mcx_cmd_chk.sv
rtl/chk/mcx_commit_chk.sv
rtl/chk/mcx_egress_chk.sv
rtl/chk/mcx_gcm_core_chk.sv
rtl/chk/mcx_lane_core_chk.sv
rtl/chk/mcx_chacha_gen_chk.sv
rtl/chk/mcx_chacha_core_chk.sv
rtl/chk/mcx_poly1305_chk.sv
rtl/chk/mcx_esp_chk.sv
rtl/chk/mcx_parser_chk.sv
rtl/chk/mcx_classify_chk.sv
rtl/chk/mcx_drr_chk.sv
rtl/chk/mcx_sched_chk.sv
rtl/chk/mcx_sched_debt_chk.sv
rtl/chk/mcx_sched_hold_chk.sv
rtl/chk/mcx_sched_lease_near_chk.sv
rtl/chk/mcx_sched_park_chk.sv
rtl/chk/mcx_isolation_chk_pkg.sv
rtl/chk/mcx_isolation_chk.sv
rtl/chk/mcx_isolation_lane_chk.sv
rtl/chk/mcx_isolation_bind.sv
rtl/chk/mcx_sched_bind.sv
rtl/chk/mcx_seq_chk.sv
rtl/chk/mcx_spi_chk.sv
rtl/chk/mcx_spi_insert_chk.sv
rtl/chk/mcx_spi_bind.sv
rtl/chk/mcx_stats_chk.sv
rtl/chk/mcx_stats_life_chk.sv
rtl/chk/mcx_stats_event_chk.sv
rtl/chk/mcx_stats_bind.sv
