// Checker binding for the sequencing unit

bind mcx_seq_replay mcx_seq_chk u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .check_accept(check_valid && check_ready),
    .check_answer(dispatch.resp_valid),
    .commit_accept(commit.req_valid && commit.req_ready),
    .commit_answer(commit.resp_valid),
    .lease_push(u_out.u_lease.push_valid),
    .lease_queue_ready(u_out.u_lease.queue_ready),
    .lease_done(lease_mem.done_valid),
    .lease_sent_valid(u_out.u_lease.sent_valid),
    .mem_req_valid(lease_mem.req_valid),
    .mem_req_ready(lease_mem.req_ready),
    .mem_req_addr(lease_mem.req_addr),
    .wb_answer(wb.seq_resp_valid),
    .wb_slot_pending(u_out.wb_pending),
    .window_write(u_window.update_write),
    .window_read_granted(u_window.update_read && u_window.update_grant),
    .check_waiting(check_valid && !check_ready),
    .lease_error(lease_mem.done_valid && lease_mem.done_error && u_out.u_lease.sent_valid),
    .expire_valid(expire.valid),
    .expire_restore(u_out.restore_valid),
    .report_push(u_out.u_lease.error_valid),
    .report_room(u_out.u_lease.report_in_ready)
);

bind mcx_seq_replay mcx_valid_ready_chk #(
    .WIDTH($bits(mcx_pkg::event_t))
) u_event_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (events.valid),
    .ready  (events.ready),
    .payload(events.evt)
);
