// Checkers on the scheduler

bind mcx_drr mcx_drr_chk u_drr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .allow            (allow),
    .serve            (serve),
    .grant            (grant),
    .open             (open),
    .queue_nonempty   (queue_nonempty),
    .conforming       (conforming),
    .pick_valid       (pick_valid),
    .pick_queue       (pick_queue),
    .inflight_out     (inflight[mcx_pkg::DIR_OUT]),
    .inflight_in      (inflight[mcx_pkg::DIR_IN]),
    .return_valid     (return_valid),
    .return_dir       (return_dir),
    .return_length    (return_length),
    .pick_length      (pick_length),
    .charge_out       (charge_length[mcx_pkg::DIR_OUT]),
    .charge_in        (charge_length[mcx_pkg::DIR_IN]),
    .growth_valid     (growth_valid),
    .growth_bytes     (growth_bytes),
    .owed_growth_queue(owed[growth_queue])
);

bind mcx_sched mcx_sched_chk u_sched_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pop_valid        (pop_valid),
    .pop_nonempty     (nonempty[candidate_list[pop_select]]),
    .s3_valid         (u_dispatch.u_ctx.s3_valid),
    .s3_apply         (u_dispatch.u_ctx.s3_apply),
    .ctx_resp_valid   (ctx.resp_valid),
    .check_push       (u_dispatch.s4_valid),
    .check_in_ready   (u_dispatch.check_in_ready),
    .key_in_ready     (u_dispatch.key_in_ready),
    .precheck_push    (u_dispatch.precheck_push),
    .precheck_in_ready(u_dispatch.precheck_in_ready),
    .precheck_issue   (u_dispatch.precheck_issue),
    .result_in_ready  (u_dispatch.u_decide.result_in_ready),
    .r_valid          (u_dispatch.u_decide.r_valid),
    .r_apply          (u_dispatch.r_check.apply),
    .seq_resp_valid   (seq.resp_valid),
    .life_resp_valid  (life.resp_valid),
    .retry_read       (u_retry.read_pending),
    .retry_room       (u_retry.out_ready),
    .take_valid       (seq.take_valid),
    .write_valid      (life.write_valid),
    .h_valid          (u_dispatch.h_valid),
    .h_to_lane        (u_dispatch.h_hand.to_lane),
    .h_lane_valid     (u_dispatch.h_lane_valid),
    .tag_valid        (tag.valid),
    .tag_ready        (tag.ready),
    .template_push    (u_dispatch.template_push),
    .template_in_ready(u_dispatch.template_in_ready),
    .job_push         (u_dispatch.u_handoff.job_push),
    .job_in_ready     (u_dispatch.u_handoff.job_in_ready),
    .lane_fire        (u_dispatch.j_fire),
    .template_page    (u_dispatch.template_head.head),
    .job_page         (u_dispatch.job_head.head),
    .flush_valid      (flush_valid),
    .flush_drained    (flush_drained),
    .flush_grant      (flush_grant),
    .pick_valid       (pick_valid),
    .h_flushed        (u_dispatch.h_hand.flushed),
    .tag_flushed      (tag.drop_reason == mcx_pkg::DROP_FLUSHED),
    .tag_to_lane      (tag.to_lane),
    .decide_fire      (u_dispatch.r_fire),
    .decide_fragment  (u_dispatch.r_check.transport_default),
    .decide_to_lane   (u_dispatch.r_hand.to_lane),
    .decide_take      (u_dispatch.u_decide.r_record.seq_valid),
    .decide_charge    (u_dispatch.u_decide.r_record.life_valid)
);

bind mcx_dispatch mcx_valid_ready_chk #(
    .WIDTH($bits(mcx_sched_pkg::precheck_req_t))
) u_precheck_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (precheck_valid),
    .ready  (precheck_issue),
    .payload(precheck_head)
);

bind mcx_dispatch mcx_valid_ready_chk #(
    .WIDTH(mcx_pkg::LANE_W + $bits(mcx_pkg::drop_reason_e) + mcx_pkg::SEQ_W + mcx_pkg::PAGE_W)
) u_tag_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (tag.valid),
    .ready  (tag.ready),
    .payload({tag.lane, tag.drop_reason, tag.seq, tag.head})
);

bind mcx_sched mcx_valid_ready_chk #(
    .WIDTH($bits(mcx_pkg::pkt_desc_t))
) u_retry_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (retry.valid),
    .ready  (retry.ready),
    .payload(retry.desc)
);

bind mcx_dispatch_ctx mcx_isolation_chk u_isolation_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_valid(s4_valid),
    .read_apply(s4_apply),
    .read_desc (s4_desc),
    .read_ctx  (s4_ctx)
);

bind mcx_drr_dir mcx_sched_debt_chk #(
    .TENANT_COUNT(TENANT_COUNT)
) u_debt_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state),
    .current     (current),
    .leave       (leave),
    .grant       (grant),
    .grant_length(grant_length),
    .deficit     (deficit),
    .next_debt   (next_debt)
);

bind mcx_sched mcx_sched_hold_chk u_hold_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lease_fill_valid(seq.lease_fill_valid),
    .hold_pick       (u_hold.hold_pick),
    .hold_open       (u_hold.hold_open),
    .hold_slot       (u_hold.hold_slot),
    .release_valid   (release_valid),
    .parked_valid    (parked_valid),
    .splice_take     (u_lists.splice_take),
    .append_valid    (append_valid),
    .r_valid         (u_dispatch.u_decide.r_valid),
    .r_apply         (u_dispatch.r_check.apply),
    .r_outbound      (u_dispatch.r_check.desc.pkt.dir == mcx_pkg::DIR_OUT),
    .r_slot          (u_dispatch.r_check.desc.slot),
    .lease_wait      (u_dispatch.u_decide.lease_wait)
);

bind mcx_dispatch_decide mcx_sched_lease_near_chk u_lease_near_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (r_valid && r_check.apply && outbound),
    .lease_end(seq.resp_lease_end),
    .seq_now  (seq_now),
    .near     (lease_near)
);

bind mcx_sched mcx_sched_park_chk u_park_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .hold_valid   (u_park.hold_valid),
    .hold_slot    (u_park.hold_slot),
    .decided_valid(decided_valid),
    .decided_park (decided_park),
    .park_held    (park_held),
    .park_parking (park_parking),
    .park_room    (park_room),
    .out_apply    (u_dispatch.u_decide.out_apply),
    .lease_wait   (u_dispatch.u_decide.lease_wait),
    .issue_valid  (decided_valid && u_dispatch.r_hand.to_lane && u_dispatch.u_decide.outbound),
    .issue_seq    (u_dispatch.u_decide.seq_now),
    .lease_end    (seq.resp_lease_end),
    .parked_valid (parked_valid),
    .append_valid (append_valid),
    .append_list  (append_list)
);
