// Checkers on the context cache

bind mcx_sa_cache mcx_cache_chk u_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .unpin_valid(unpin_q),
    .unpin_pins(u_tags.pins[unpin_slot_q]),
    .pin_add(pin_add && d_done),
    .pin_same_slot(pin_add_slot == unpin_slot_q),
    .mshr_valid(entry_valid),
    .mshr_sa(entry_sa),
    .fill_write(d_done && d_item.kind == mcx_cache_pkg::STAGE_FILL),
    .fill_filling(slot_tag.filling)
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

bind mcx_fill_buffer mcx_cache_fill_chk u_fill_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .last(resp_last),
    .beat_is_last(beat[resp_id] == '1),
    .done_push(done_push),
    .done_ready(done_ready)
);
