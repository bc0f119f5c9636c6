rtl/pkg/mcx_pkg.sv
rtl/if/mcx_alloc_if.sv
rtl/if/mcx_axis_if.sv
rtl/if/mcx_cache_cmd_if.sv
rtl/if/mcx_cell_rd_if.sv
rtl/if/mcx_cell_wr_if.sv
rtl/if/mcx_core_job_if.sv
rtl/if/mcx_core_tag_if.sv
rtl/if/mcx_core_text_if.sv
rtl/if/mcx_ctx_rd_if.sv
rtl/if/mcx_desc_if.sv
rtl/if/mcx_enq_if.sv
rtl/if/mcx_event_if.sv
rtl/if/mcx_expire_if.sv
rtl/if/mcx_lane_done_if.sv
rtl/if/mcx_lane_job_if.sv
rtl/if/mcx_life_if.sv
rtl/if/mcx_link_if.sv
rtl/if/mcx_list_op_if.sv
rtl/if/mcx_mem_rd_if.sv
rtl/if/mcx_mem_wr_if.sv
rtl/if/mcx_page_free_if.sv
rtl/if/mcx_parse_if.sv
rtl/if/mcx_release_if.sv
rtl/if/mcx_seq_commit_if.sv
rtl/if/mcx_slot_fill_if.sv
rtl/if/mcx_slot_wb_if.sv
rtl/if/mcx_stats_rd_if.sv
rtl/if/mcx_seq_dispatch_if.sv
rtl/if/mcx_spi_cmd_if.sv
rtl/if/mcx_spi_lookup_if.sv
rtl/if/mcx_stat_if.sv
rtl/if/mcx_stored_if.sv
rtl/if/mcx_tag_if.sv
rtl/if/mcx_tenant_cfg_if.sv
rtl/if/mcx_unpin_if.sv
rtl/common/mcx_ram_macro_pkg.sv
rtl/common/mcx_arb_prio.sv
rtl/common/mcx_arb_rr.sv
rtl/common/mcx_crc32.sv
rtl/common/mcx_ffs_from.sv
rtl/common/mcx_fifo.sv
rtl/common/mcx_fifo_ram.sv
rtl/common/mcx_ram_1r1w.sv
rtl/common/mcx_ram_1r1w_tile.sv
rtl/common/mcx_ram_sp.sv
rtl/common/mcx_ram_sp_tile.sv
rtl/common/mcx_reg_slice.sv
rtl/common/mcx_regfile.sv
rtl/lane/mcx_aes_sbox.sv
rtl/lane/mcx_aes_round.sv
rtl/lane/mcx_gf128_mul.sv
