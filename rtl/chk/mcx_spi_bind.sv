// Checkers on the SPI lookup unit

bind mcx_spi_lookup mcx_spi_chk #(
    .ENGINE_SLOT_PERIOD(ENGINE_SLOT_PERIOD),
    .BUCKETS(mcx_pkg::SPI_BUCKETS)
) u_spi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clearing(clearing),
    .in_ready(in_desc.ready),
    .out_valid(out_desc.valid),
    .engine_req_valid(table_port.req_valid),
    .engine_grant(engine_grant),
    .lookup_read(lookup_read),
    .s2_valid(s2_valid),
    .fifo_in_ready(fifo_in_ready)
);

bind mcx_spi_lookup mcx_valid_ready_chk #(
    .WIDTH($bits(mcx_pkg::pkt_desc_t))
) u_in_desc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(in_desc.valid),
    .ready(in_desc.ready),
    .payload(in_desc.desc)
);

bind mcx_spi_lookup mcx_valid_ready_chk #(
    .WIDTH($bits(mcx_pkg::pkt_desc_t))
) u_out_desc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_desc.valid),
    .ready(out_desc.ready),
    .payload(out_desc.desc)
);

bind mcx_spi_insert mcx_spi_insert_chk u_insert_chk (
    .clk(clk),
    .rst_n(rst_n),
    .table_ready(table_port.table_ready),
    .req_valid(cmd.req_valid),
    .req_ready(cmd.req_ready),
    .resp_valid(cmd.resp_valid),
    .resp_status(cmd.resp_status),
    .table_req_valid(table_port.req_valid),
    .table_req_write(table_port.req_write),
    .table_grant(table_port.req_grant),
    .table_resp_valid(table_port.resp_valid),
    .expect_table_response(state == STATE_PROBE_WAIT || state == STATE_APPLY_WAIT)
);

bind mcx_spi_insert mcx_valid_ready_chk #(
    .WIDTH(1 + mcx_pkg::TENANT_W + 32 + mcx_pkg::SA_W)
) u_cmd_req_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(cmd.req_valid),
    .ready(cmd.req_ready),
    .payload({cmd.req_delete, cmd.req_tenant, cmd.req_spi, cmd.req_sa})
);
