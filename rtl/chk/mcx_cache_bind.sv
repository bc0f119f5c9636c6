// Checkers on the context cache

bind mcx_sa_cache mcx_cache_chk u_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .unpin_valid(unpin_q),
    .unpin_pins(u_read.u_tags.u_pins.words[unpin_slot_q]),
    .pin_add(u_read.pin_add_q),
    .pin_same_slot(u_read.pin_add_slot_q == unpin_slot_q),
    .mshr_valid(entry_valid),
    .mshr_sa(entry_sa),
    .mshr_tenant(entry_tenant),
    .mshr_dir(entry_dir),
    .mshr_follower(entry_follower),
    .mshr_leader(entry_leader),
    .mshr_ending(entry_ending),
    .follow_alloc(d_done && alloc && alloc_follower),
    .follow_alloc_leader(s_mshr_index),
    .lock_join(d_done && lock_join),
    .lock_join_leader(s_mshr_index),
    .enq_mshr(enq.valid && enq.ready && enq.list == mcx_pkg::LIST_MSHR),
    .enq_index(enq.mshr),
    .enq_desc(enq.desc),
    .splice(list_op.valid && list_op.ready && list_op.op == mcx_pkg::LIST_OP_SPLICE_MSHR),
    .splice_index(list_op.mshr),
    .splice_tenant(list_op.tenant),
    .splice_dir(list_op.dir),
    .fill_tag_usable(d_done && d_item.kind == mcx_cache_pkg::STAGE_FILL &&
                     u_read.tag_data.valid && u_read.tag_data.rec_valid),
    .fill_tag_tenant(u_read.tag_data.tenant),
    .fill_record_tenant(mcx_cache_pkg::record_tenant(u_mshr.record_q)),
    .fill_write(d_done && d_item.kind == mcx_cache_pkg::STAGE_FILL),
    .fill_filling(u_read.u_decide.slot_tag.filling),
    .tag_write(u_read.tag_write && d_done),
    .tag_slot(u_read.tag_slot),
    .tag_data(u_read.tag_data),
    .tag_row(u_read.tag_row),
    .tag_slot_pins(u_read.u_tags.u_pins.words[u_read.tag_slot] +
        (u_read.pin_add_q && u_read.pin_add_slot_q == u_read.tag_slot ?
         u_read.pin_add_count_q : '0)),
    .tag_slot_unpin(unpin_q && unpin_slot_q == u_read.tag_slot),
    .snapshot(u_read.r_advance),
    .snapshot_set(u_read.read_set),
    .snapshot_tags(u_read.set_tags),
    .d_valid(u_read.d_valid),
    .d_set(d_item.set),
    .d_slot(u_read.s_slot),
    .d_slot_tag(u_read.u_decide.slot_tag),
    .d_slot_used((d_item.kind != mcx_cache_pkg::STAGE_LOOKUP &&
                  d_item.kind != mcx_cache_pkg::STAGE_LOCK) ||
                 u_read.s_mshr_hit || u_read.s_overflow_hit),
    .wb_push(wb_push),
    .wb_push_ready(wb_push_ready),
    .out_push(out_push),
    .out_ready(out_ready)
);

bind mcx_sa_cache mcx_valid_ready_chk #(
    .WIDTH($bits(mcx_pkg::pkt_desc_t))
) u_enq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(enq.valid),
    .ready(enq.ready),
    .payload(enq.desc)
);

bind mcx_sa_cache mcx_cache_miss_chk u_cache_miss_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_take(u_read.lookup_take),
    .retry_take(u_read.retry_take),
    .d_done(d_done),
    .d_lookup(d_item.kind == mcx_cache_pkg::STAGE_LOOKUP),
    .d_retry(d_item.retry),
    .out_push(out_push),
    .wb_short(u_read.u_decide.wb_short),
    .mshr_short(u_read.u_decide.mshr_short),
    .wb_push(wb_push),
    .wb_room_miss(wb_room_miss),
    .retry_pick_valid(u_tenants.retry_found && !u_tenants.retry_held),
    .retry_pick(u_tenants.retry_pick),
    .retry_candidates(u_tenants.retry_candidates),
    .wb_push_valid(wb_push),
    .wb_push_sa(wb_push_sa),
    .wb_inflight(wb_inflight),
    .wb_sa(wb_sa),
    .wb_answer(u_wb.answer),
    .wb_count(u_wb.count),
    .wb_answered(u_wb.answered),
    .wb_command_count(u_wb.command_count),
    .wb_error_valid(wb_error_valid),
    .wb_error_ready(wb_error_ready),
    .read_issue(fill_mem.req_valid && fill_mem.req_ready),
    .read_sa(u_mshr.entry_sa[u_mshr.port_id]),
    .unlock_unusable(d_done && d_item.kind == mcx_cache_pkg::STAGE_UNLOCK &&
                     u_read.u_decide.unlock_drop),
    .unlock_dirty(u_read.u_decide.slot_tag.dirty),
    .unlock_unpinned(u_read.u_decide.slot_unpinned),
    .fill_event(u_event.fill_valid),
    .fill_event_free(u_event.fill_free),
    .cfg_valid(tenant_cfg.valid),
    .cfg_tenant(tenant_cfg.tenant),
    .cfg_mshr_cap(tenant_cfg.cfg.mshr_cap),
    .d_tenant(d_item.tenant),
    .overflow_claim(d_item.kind == mcx_cache_pkg::STAGE_LOOKUP && u_read.u_decide.miss &&
                    !u_read.u_decide.victim_way_found),
    .overflow_line(u_read.u_decide.free_overflow_index),
    .overflow_busy(overflow_busy),
    .overflow_ok(u_read.s_overflow_ok)
);

bind mcx_sa_cache mcx_valid_ready_chk #(
    .WIDTH($bits(mcx_pkg::event_t))
) u_event_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(events.valid),
    .ready(events.ready),
    .payload(events.evt)
);

bind mcx_fill_buffer mcx_cache_fill_chk u_fill_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .last(resp_last),
    .beat_is_last(beat[resp_id] == '1),
    .done_push(done_push),
    .done_ready(done_ready)
);

bind mcx_sa_cache mcx_cache_blocked_chk u_blocked_chk (
    .clk(clk),
    .rst_n(rst_n),
    .count(u_read.u_blocked.count),
    .adds(u_read.u_blocked.adds),
    .push_count(u_read.u_blocked.push_count),
    .pop(u_read.u_blocked.pop),
    .clear_valid(u_read.u_blocked.clear_valid),
    .busy(u_read.u_blocked.busy),
    .take(u_read.r_take),
    .miss_blocked(d_done && d_item.kind == mcx_cache_pkg::STAGE_LOOKUP && u_read.s_blocked),
    .miss_alloc(u_read.u_decide.miss)
);
