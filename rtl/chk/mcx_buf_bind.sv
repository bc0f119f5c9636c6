// Checkers on the packet buffer unit

bind mcx_buf mcx_buf_chk u_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .occupancy(occupancy),
    .free_pages(free_pages)
);

bind mcx_admission mcx_buf_admission_chk u_admission_chk (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .deny(deny),
    .grant_tenant(grant_tenant),
    .grant_dir(grant_dir),
    .used_total(used_total),
    .used_dir(used_dir),
    .min_pages(min_pages),
    .min_part(min_part),
    .min_split(min_split),
    .quota_pages(quota_pages),
    .above_min(PAGE_COUNT_W'(above_now)),
    .cfg_valid(tenant_cfg.valid),
    .cfg_tenant(tenant_cfg.tenant)
);

bind mcx_pkt_buf mcx_buf_pages_chk u_pages_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cycle_odd(cycle_odd),
    .wr_en(wr_en_q),
    .rd_en(rd_en),
    .free_pop(free_pop),
    .free_page(free_page),
    .splice_accept(splice_accept),
    .splice_head(splice_head),
    .splice_tail(splice_tail),
    .splice_pages(splice_pages),
    .link_wr_en(link_wr_en),
    .link_wr_page(link_wr_page),
    .link_wr_next(link_wr_next)
);

bind mcx_pkt_buf mcx_buf_writers_chk #(
    .WRITERS(WRITERS)
) u_writers_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_page(wr_page),
    .wr_cell(wr_cell),
    .splice_valid(splice_valid),
    .splice_ready(splice_ready),
    .walk_req(walk_req),
    .walk_grant(walk_grant),
    .walk_page(walk_page)
);

bind mcx_xbar mcx_xbar_chk #(
    .WINDOW(WINDOW)
) u_xbar_chk (
    .clk(clk),
    .rst_n(rst_n),
    .requested(requested),
    .requested_bank(requested_bank),
    .requested_page(requested_page),
    .requested_cell(requested_cell),
    .ack(ack_q),
    .resp_valid(resp_valid_q),
    .resp_slot(resp_slot_q),
    .bank_rd_en(bank_rd_en)
);

bind mcx_ingress_wr mcx_buf_ingress_chk u_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tready(beat_in.tready),
    .cell_room(cell_room),
    .request_room(request_room),
    .close_open(close_open),
    .alloc_req(alloc.req),
    .alloc_grant(alloc.grant),
    .alloc_deny(alloc.deny),
    .alloc_tenant(alloc.tenant),
    .alloc_dir(alloc.dir)
);

bind mcx_ingress_wr mcx_valid_ready_chk #(
    .WIDTH(mcx_pkg::PAGE_W + 1 + mcx_pkg::CELL_W)
) u_cell_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(cell_wr.valid),
    .ready(cell_wr.ready),
    .payload({cell_wr.page, cell_wr.cell_sel, cell_wr.data})
);

bind mcx_ingress_wr mcx_valid_ready_chk #(
    .WIDTH(2 * mcx_pkg::PAGE_W)
) u_link_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(link_wr.wr_valid),
    .ready(link_wr.wr_ready),
    .payload({link_wr.wr_page, link_wr.wr_next})
);
