[tasks]
bmc
cover

[options]
bmc: mode bmc
# Bounded proof of depth 14, because abc pdr does not close at this size
bmc: depth 14
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top mcx_commit_formal mcx_pkg.sv mcx_ram_macro_pkg.sv mcx_commit_pkg.sv mcx_tag_if.sv mcx_lane_done_if.sv mcx_seq_commit_if.sv mcx_release_if.sv mcx_unpin_if.sv mcx_stat_if.sv mcx_page_free_if.sv mcx_ffs_from.sv mcx_arb_rr.sv mcx_fifo.sv mcx_ram_1r1w.sv mcx_ram_1r1w_tile.sv mcx_commit_hold.sv mcx_commit_pool.sv mcx_commit_pick.sv mcx_commit_lanes.sv mcx_commit_finish.sv mcx_commit_link.sv mcx_commit_tags.sv mcx_commit_decide.sv mcx_commit_unsent.sv mcx_commit.sv mcx_commit_formal_chk.sv mcx_commit_formal.sv
prep -top mcx_commit_formal
cutpoint w:u_commit.commit_data w:u_commit.result_data w:u_commit.finish_ready

[files]
rtl/pkg/mcx_pkg.sv
rtl/common/mcx_ram_macro_pkg.sv
rtl/commit/mcx_commit_pkg.sv
rtl/if/mcx_tag_if.sv
rtl/if/mcx_lane_done_if.sv
rtl/if/mcx_seq_commit_if.sv
rtl/if/mcx_release_if.sv
rtl/if/mcx_unpin_if.sv
rtl/if/mcx_stat_if.sv
rtl/if/mcx_page_free_if.sv
rtl/common/mcx_ffs_from.sv
rtl/common/mcx_arb_rr.sv
rtl/common/mcx_fifo.sv
rtl/common/mcx_ram_1r1w.sv
rtl/common/mcx_ram_1r1w_tile.sv
rtl/commit/mcx_commit_hold.sv
rtl/commit/mcx_commit_pool.sv
rtl/commit/mcx_commit_pick.sv
rtl/commit/mcx_commit_lanes.sv
rtl/commit/mcx_commit_finish.sv
rtl/commit/mcx_commit_link.sv
rtl/commit/mcx_commit_tags.sv
rtl/commit/mcx_commit_decide.sv
rtl/commit/mcx_commit_unsent.sv
rtl/commit/mcx_commit.sv
formal/mcx_commit_formal_chk.sv
formal/mcx_commit_formal.sv
