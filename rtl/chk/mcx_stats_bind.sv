// Checkers on the statistics unit and the event writer

bind mcx_stats mcx_stats_chk u_stats_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .life_req_valid  (life.req_valid),
    .life_resp_valid (life.resp_valid),
    .life_write_valid(life.write_valid),
    .wb_go           (wb_go),
    .fill_go         (fill_go),
    .rd_req_valid    (rd.req_valid),
    .rd_req_ready    (rd.req_ready),
    .rd_resp_valid   (rd.resp_valid),
    .wb_resp_valid   (wb.stats_resp_valid),
    .event_valid     (events.valid),
    .event_ready     (events.ready),
    .event_kind      (events.evt.kind),
    .event_count     (events.evt.count),
    .ready           (ready)
);

bind mcx_stats mcx_stats_life_chk u_life_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .life_resp_valid (life.resp_valid),
    .life_write_valid(life.write_valid),
    .life_write_slot (life.write_slot),
    .life_write_count(life.write_count),
    .fill_go         (fill_go),
    .clear_swap      (clear_swap),
    .clear_slot      (clear_slot),
    .clear_count     (clear_count),
    .read_slot       (read_slot),
    .read_count      (life_count)
);

bind mcx_event_wr mcx_stats_event_chk u_event_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .used       (used),
    .ring_size  (ring_size),
    .waiting    (waiting),
    .load_msi   (load_msi),
    .evt_base   (evt_base),
    .req_valid  (mem.req_valid),
    .req_ready  (mem.req_ready),
    .req_addr   (mem.req_addr),
    .data_valid (mem.data_valid),
    .data_ready (mem.data_ready),
    .data       (mem.data),
    .data_strb  (mem.data_strb),
    .done_valid (mem.done_valid),
    .done_error (mem.done_error),
    .tag_valid  (tag_valid),
    .source_take(source_take),
    .dropped    (dropped),
    .issued     (issued),
    .answered   (answered),
    .produced   (produced),
    .evt_prod   (evt_prod),
    .unsent_lost(unsent_lost),
    .events_lost(events_lost)
);
