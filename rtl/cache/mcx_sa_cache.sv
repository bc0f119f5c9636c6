// SA context cache
module mcx_sa_cache
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] ctx_base,
    input logic [          31:0] ctx_epoch,
    input logic [          23:0] cold_time,
    input logic [ CACHE_WAY_W:0] set_way_limit,

    mcx_desc_if.sink        lookup,
    mcx_desc_if.sink        retry,
    mcx_enq_if.source       enq,
    mcx_list_op_if.source   list_op,
    mcx_unpin_if.sink       unpin,
    mcx_ctx_rd_if.server    dispatch,
    mcx_cache_cmd_if.server cmd,
    mcx_tenant_cfg_if.sink  tenant_cfg,
    mcx_mem_rd_if.client    fill_mem,
    mcx_mem_wr_if.client    wb_mem,
    mcx_slot_fill_if.cache  slot_fill,
    mcx_slot_wb_if.cache    slot_wb,
    mcx_event_if.source     events,

    output logic [TENANTS-1:0][DIRS-1:0][LOOKED_UP_W-1:0] looked_up_count
);

  // Registers of misses
  logic mshr_hit;
  mshr_t mshr_index;
  logic own_hit;
  mshr_t own_index;
  logic other_dir_hit;
  mshr_t other_dir_index;
  logic [MSHRS-1:0] follow_mask;
  logic [MSHRS-1:0] follow_marked;
  logic [MSHRS-1:0] end_ready;
  logic follow_take;
  mshr_t follow_take_index;
  logic end_take;
  mshr_t end_take_index;
  logic alloc_follower;
  mshr_t merge_index;
  logic end_start;
  mshr_t end_index;
  logic [MSHRS-1:0] end_mark;
  logic end_again;
  logic [MSHRS-1:0] entry_ending;
  logic [MSHRS-1:0] overflow_busy;
  logic free_found;
  mshr_t free_index;
  logic [MSHR_W:0] free_count;
  mshr_t free_overflow_index;
  logic [MSHR_W:0] free_overflow_count;
  logic alloc;
  mshr_t alloc_index;
  slot_t alloc_slot;
  logic alloc_command;
  logic alloc_locked;
  logic alloc_counted;
  logic merge;
  logic lock_join;
  logic to_lock;
  logic release_entry;
  mshr_t release_index;
  sa_t [MSHRS-1:0] entry_sa;
  tenant_t [MSHRS-1:0] entry_tenant;
  dir_e [MSHRS-1:0] entry_dir;
  slot_t [MSHRS-1:0] entry_slot;
  logic [MSHRS-1:0] entry_command;
  logic [MSHRS-1:0] entry_counted;
  logic [MSHRS-1:0][LIST_COUNT_W-1:0] entry_count;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic [MSHRS-1:0] entry_valid;
  logic [MSHRS-1:0] entry_follower;
  mshr_t [MSHRS-1:0] entry_leader;
  // verilator lint_on UNUSEDSIGNAL
  logic fill_done_valid;
  logic fill_done_ready;
  mshr_t fill_done_index;
  logic fill_rec_valid;
  tenant_t fill_tenant;
  dir_e fill_dir;
  crypto_ctx_t fill_ctx;
  logic fill_error;
  logic fill_stale;

  // Write-back
  logic wb_push;
  logic wb_push_ready;
  logic wb_room_miss;
  logic wb_room_other;
  logic wb_room_command;
  slot_t wb_push_slot;
  sa_t wb_push_sa;
  tenant_t wb_push_tenant;
  logic wb_push_deleted;
  logic wb_free;
  logic [WB_W-1:0] wb_free_index;
  logic wb_error_valid;
  logic wb_error_ready;
  sa_t wb_error_sa;
  tenant_t wb_error_tenant;
  logic wb_command_error;
  logic wb_free_error;

  // Blocked SA updates
  logic block_valid;
  sa_t block_sa;
  logic block_set;
  logic block_room;

  // Memory error events
  logic fill_event_free;
  logic [WB_DEPTH-1:0] wb_inflight;
  sa_t [WB_DEPTH-1:0] wb_sa;
  logic [WB_DEPTH-1:0] wb_uncaptured;
  slot_t [WB_DEPTH-1:0] wb_slot;
  logic wb_idle;

  // Crypto array clients: fill write, command access, write-back read
  logic fill_array_valid;
  logic fill_array_ready;
  slot_t fill_array_slot;
  crypto_ctx_t fill_array_data;
  logic cmd_array_valid;
  logic cmd_array_ready;
  logic cmd_array_write;
  slot_t cmd_array_slot;
  crypto_ctx_t cmd_array_data;
  logic wb_array_valid;
  logic wb_array_ready;
  slot_t wb_array_slot;
  logic access_valid;
  logic access_ready;
  logic access_write;
  slot_t access_slot;
  crypto_ctx_t access_data;
  logic access_read_valid;
  crypto_ctx_t access_read_data;
  logic read_owner_cmd;

  // Per-slot field clients: fill and command
  logic fill_fields_valid;
  logic fill_fields_done;
  slot_t fill_fields_slot;
  sa_t fill_fields_sa;
  dir_e fill_fields_dir;
  logic fill_fields_usable;
  slot_fields_t fill_fields_data;
  logic cmd_fields_valid;
  logic cmd_fields_done;
  slot_t cmd_fields_slot;
  sa_t cmd_fields_sa;
  dir_e cmd_fields_dir;
  logic cmd_fields_life_only;
  slot_fields_t cmd_fields_data;
  logic fields_busy;
  logic fields_from_cmd;
  logic seq_taken;
  logic stats_taken;
  logic seq_needed;
  logic seq_held;
  logic fields_done;

  // Old contexts
  logic old_load;
  logic [PIN_W-1:0] old_load_count;
  logic old_free;
  logic [OLD_CTX_ENTRIES-1:0] old_live;
  slot_t [OLD_CTX_ENTRIES-1:0] old_slot;
  crypto_ctx_t cmd_old_ctx;

  // Commands
  logic cmd_op_valid;
  logic cmd_op_ready;
  stage_item_t cmd_op_item;
  logic grant_valid;
  slot_t grant_slot;
  logic grant_rec_valid;
  logic grant_from_fill;
  logic grant_blocked;
  logic step_done;
  logic step_more;

  // Unpin, registered
  logic unpin_q;
  slot_t unpin_slot_q;
  logic unpin_version_q;

  // Read and decision stages
  // verilator lint_off UNUSEDSIGNAL
  // Only some fields of the items are used here
  stage_item_t r_item;
  stage_item_t d_item;
  // verilator lint_on UNUSEDSIGNAL
  logic d_done;
  mshr_t s_mshr_index;
  logic occupancy_ok;
  logic mshr_ok;
  logic overflow_ok;
  logic [SLOTS-1:0] versions;

  // Decision outputs
  logic out_push;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic out_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic out_room;
  sched_item_t out_item;
  logic looked_up;
  logic pend_add;
  logic pend_take;
  logic pend_clear;
  logic used_add;
  logic used_drop;
  tenant_t used_drop_tenant;
  logic occ_add;
  tenant_t occ_add_tenant;
  logic occ_drop;
  tenant_t occ_drop_tenant;
  logic overflow_add;
  logic overflow_drop;
  mshr_t overflow_drop_line;
  logic pending_nonempty;

  // Idle time base
  logic [20:0] tick_count;
  logic idle_tick;

  // ---------------------------------------------------------------------------------------------
  // Units

  mcx_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(ctx_base),
      .ctx_epoch(ctx_epoch),
      .search_sa(r_item.sa),
      .search_tenant(r_item.tenant),
      .search_dir(r_item.desc.pkt.dir),
      .search_hit(mshr_hit),
      .search_index(mshr_index),
      .own_hit(own_hit),
      .own_index(own_index),
      .other_dir_hit(other_dir_hit),
      .other_dir_index(other_dir_index),
      .follow_mask(follow_mask),
      .overflow_busy(overflow_busy),
      .free_found(free_found),
      .free_index(free_index),
      .free_count(free_count),
      .free_overflow_index(free_overflow_index),
      .free_overflow_count(free_overflow_count),
      .alloc(alloc && d_done),
      .alloc_index(alloc_index),
      .alloc_sa(d_item.sa),
      .alloc_tenant(d_item.tenant),
      .alloc_dir(d_item.desc.pkt.dir),
      .alloc_slot(alloc_slot),
      .alloc_command(alloc_command),
      .alloc_locked(alloc_locked),
      .alloc_counted(alloc_counted),
      .alloc_follower(alloc_follower),
      .alloc_leader(s_mshr_index),
      .merge(merge && d_done),
      .merge_index(merge_index),
      .lock_join(lock_join && d_done),
      .lock_join_index(s_mshr_index),
      .to_lock(to_lock && d_done),
      .to_lock_index(d_item.mshr),
      .release_entry(release_entry && d_done),
      .release_index(release_index),
      .end_start(end_start && d_done),
      .end_index(end_index),
      .end_mark(end_mark),
      .end_again(end_again && d_done),
      .follow_take(follow_take),
      .follow_take_index(follow_take_index),
      .end_take(end_take),
      .end_take_index(end_take_index),
      .follow_marked(follow_marked),
      .end_ready(end_ready),
      .entry_sa(entry_sa),
      .entry_tenant(entry_tenant),
      .entry_dir(entry_dir),
      .entry_slot(entry_slot),
      .entry_command(entry_command),
      .entry_counted(entry_counted),
      .entry_count(entry_count),
      .entry_valid(entry_valid),
      .entry_follower(entry_follower),
      .entry_ending(entry_ending),
      .entry_leader(entry_leader),
      .wb_inflight(wb_inflight),
      .wb_sa(wb_sa),
      .wb_free(wb_free),
      .wb_free_index(wb_free_index),
      .wb_free_error(wb_free_error),
      .wb_uncaptured(wb_uncaptured),
      .wb_slot(wb_slot),
      .array_valid(fill_array_valid),
      .array_ready(fill_array_ready),
      .array_slot(fill_array_slot),
      .array_data(fill_array_data),
      .fields_valid(fill_fields_valid),
      .fields_done(fill_fields_done),
      .fields_slot(fill_fields_slot),
      .fields_sa(fill_fields_sa),
      .fields_dir(fill_fields_dir),
      .fields_usable(fill_fields_usable),
      .fields_data(fill_fields_data),
      .done_valid(fill_done_valid),
      .done_ready(fill_done_ready),
      .done_index(fill_done_index),
      .done_rec_valid(fill_rec_valid),
      .done_tenant(fill_tenant),
      .done_dir(fill_dir),
      .done_ctx(fill_ctx),
      .done_error(fill_error),
      .done_stale(fill_stale),
      .mem(fill_mem)
  );

  mcx_cache_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(ctx_base),
      .push_valid(wb_push),
      .push_ready(wb_push_ready),
      .room_miss(wb_room_miss),
      .room_other(wb_room_other),
      .room_command(wb_room_command),
      .push_slot(wb_push_slot),
      .push_sa(wb_push_sa),
      .push_tenant(wb_push_tenant),
      .push_deleted(wb_push_deleted),
      .push_command(d_item.kind == STAGE_EVICT || d_item.kind == STAGE_FLUSH),
      .inflight(wb_inflight),
      .inflight_sa(wb_sa),
      .uncaptured(wb_uncaptured),
      .entry_slot(wb_slot),
      .idle(wb_idle),
      .free(wb_free),
      .free_index(wb_free_index),
      .free_error(wb_free_error),
      .block_valid(block_valid),
      .block_sa(block_sa),
      .block_set(block_set),
      .block_room(block_room),
      .error_valid(wb_error_valid),
      .error_ready(wb_error_ready),
      .error_sa(wb_error_sa),
      .error_tenant(wb_error_tenant),
      .command_error(wb_command_error),
      .array_valid(wb_array_valid),
      .array_ready(wb_array_ready),
      .array_slot(wb_array_slot),
      .array_read_valid(access_read_valid && !read_owner_cmd),
      .array_read_data(access_read_data),
      .fields(slot_wb),
      .mem(wb_mem)
  );

  mcx_ctx_array u_array (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .versions(versions),
      .access_valid(access_valid),
      .access_ready(access_ready),
      .access_write(access_write),
      .access_slot(access_slot),
      .access_data(access_data),
      .read_valid(access_read_valid),
      .read_data(access_read_data),
      .old_load(old_load && d_done),
      .old_load_slot(d_item.desc.slot),
      .old_load_count(old_load_count),
      .old_load_ctx(cmd_old_ctx),
      .old_free(old_free),
      .unpin_valid(unpin_q),
      .unpin_slot(unpin_slot_q),
      .unpin_version(unpin_version_q),
      .old_live(old_live),
      .old_slot(old_slot)
  );

  mcx_cache_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .op_valid(cmd_op_valid),
      .op_ready(cmd_op_ready),
      .op_item(cmd_op_item),
      .grant_valid(grant_valid && d_done),
      .grant_slot(grant_slot),
      .grant_rec_valid(grant_rec_valid),
      .grant_from_fill(grant_from_fill),
      .grant_blocked(grant_blocked),
      .grant_error(fill_error && grant_from_fill),
      .grant_ctx(fill_ctx),
      .step_done(step_done),
      .step_more(step_more),
      .array_valid(cmd_array_valid),
      .array_ready(cmd_array_ready),
      .array_write(cmd_array_write),
      .array_slot(cmd_array_slot),
      .array_data(cmd_array_data),
      .array_read_valid(access_read_valid && read_owner_cmd),
      .array_read_data(access_read_data),
      .fields_valid(cmd_fields_valid),
      .fields_done(cmd_fields_done),
      .fields_slot(cmd_fields_slot),
      .fields_sa(cmd_fields_sa),
      .fields_dir(cmd_fields_dir),
      .fields_life_only(cmd_fields_life_only),
      .fields_data(cmd_fields_data),
      .old_free(old_free),
      .old_live(old_live),
      .old_slot(old_slot),
      .old_ctx(cmd_old_ctx),
      .wb_inflight(wb_inflight),
      .wb_sa(wb_sa),
      .wb_idle(wb_idle),
      .wb_error(wb_command_error)
  );

  mcx_cache_event u_event (
      .clk(clk),
      .rst_n(rst_n),
      .fill_valid(d_done && d_item.kind == STAGE_FILL && fill_error),
      .fill_sa(d_item.sa),
      .fill_tenant(d_item.tenant),
      .fill_free(fill_event_free),
      .wb_valid(wb_error_valid),
      .wb_ready(wb_error_ready),
      .wb_sa(wb_error_sa),
      .wb_tenant(wb_error_tenant),
      .events(events)
  );

  // ---------------------------------------------------------------------------------------------
  // Crypto array access, fill first, then commands, then write-back

  always_comb begin
    fill_array_ready = 1'b0;
    cmd_array_ready = 1'b0;
    wb_array_ready = 1'b0;
    access_valid = 1'b1;
    access_write = 1'b1;
    access_slot = fill_array_slot;
    access_data = fill_array_data;
    if (fill_array_valid) begin
      fill_array_ready = access_ready;
    end else if (cmd_array_valid) begin
      cmd_array_ready = access_ready;
      access_write = cmd_array_write;
      access_slot = cmd_array_slot;
      access_data = cmd_array_data;
    end else if (wb_array_valid) begin
      wb_array_ready = access_ready;
      access_write = 1'b0;
      access_slot = wb_array_slot;
    end else begin
      access_valid = 1'b0;
      access_write = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owner_cmd <= 1'b0;
    end else if (access_valid && access_ready && !access_write) begin
      read_owner_cmd <= !fill_array_valid && cmd_array_valid;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-slot fields, one client at a time until both units have taken them

  assign fields_done = (seq_taken || !seq_needed || (slot_fill.seq_valid && slot_fill.seq_ready)) &&
      (stats_taken || slot_fill.stats_ready) && fields_busy;
  assign fill_fields_done = fields_done && !fields_from_cmd;
  assign cmd_fields_done = fields_done && fields_from_cmd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fields_busy <= 1'b0;
      fields_from_cmd <= 1'b0;
      seq_taken <= 1'b0;
      stats_taken <= 1'b0;
    end else if (!fields_busy) begin
      fields_busy <= fill_fields_valid || cmd_fields_valid;
      fields_from_cmd <= !fill_fields_valid && cmd_fields_valid;
    end else if (fields_done) begin
      fields_busy <= 1'b0;
      seq_taken   <= 1'b0;
      stats_taken <= 1'b0;
    end else begin
      seq_taken   <= seq_taken || (slot_fill.seq_valid && slot_fill.seq_ready);
      stats_taken <= stats_taken || (slot_fill.stats_valid && slot_fill.stats_ready);
    end
  end

  // An update leaves the sequence and window alone, and so does a fill of an unusable record,
  // which must write no lease. A record expired on a lease error goes to the sequencing unit
  // after the statistics unit has taken it, so the expiry that the sequencing unit then raises
  // lands after the fill has cleared the old one.
  assign seq_needed = fields_from_cmd ? !cmd_fields_life_only : fill_fields_usable;
  assign seq_held = slot_fill.lease_expired && !stats_taken;
  assign slot_fill.seq_valid = fields_busy && !seq_taken && seq_needed && !seq_held;
  assign slot_fill.stats_valid = fields_busy && !stats_taken;
  assign slot_fill.slot = fields_from_cmd ? cmd_fields_slot : fill_fields_slot;
  assign slot_fill.sa = fields_from_cmd ? cmd_fields_sa : fill_fields_sa;
  assign slot_fill.tenant = fields_from_cmd ? cmd_fields_data.tenant : fill_fields_data.tenant;
  assign slot_fill.dir = fields_from_cmd ? cmd_fields_dir : fill_fields_dir;
  assign slot_fill.from_record = !fields_from_cmd;
  assign slot_fill.life_only = fields_from_cmd && cmd_fields_life_only;
  assign slot_fill.seq = fields_from_cmd ? cmd_fields_data.seq : fill_fields_data.seq;
  assign slot_fill.window = fields_from_cmd ? cmd_fields_data.window : fill_fields_data.window;
  assign slot_fill.lease_expired = fields_from_cmd ? cmd_fields_data.lease_expired :
      fill_fields_data.lease_expired;
  assign slot_fill.life = fields_from_cmd ? cmd_fields_data.life : fill_fields_data.life;
  assign slot_fill.stats = fields_from_cmd ? cmd_fields_data.stats : fill_fields_data.stats;
  assign slot_fill.limits = fields_from_cmd ? cmd_fields_data.limits : fill_fields_data.limits;

  // ---------------------------------------------------------------------------------------------
  // Unpin register

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unpin_q <= 1'b0;
    end else begin
      unpin_q <= unpin.valid;
    end
    unpin_slot_q <= unpin.slot;
    unpin_version_q <= unpin.version;
  end

  // ---------------------------------------------------------------------------------------------
  // Idle time base, one tick every eighth of the cold time

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      idle_tick  <= 1'b0;
    end else begin
      idle_tick <= 1'b0;
      if (tick_count >= 21'(cold_time >> 3)) begin
        tick_count <= '0;
        idle_tick  <= 1'b1;
      end else begin
        tick_count <= tick_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tag read and decision stages

  mcx_cache_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .set_way_limit(set_way_limit),
      .idle_tick(idle_tick),
      .lookup(lookup),
      .retry(retry),
      .cmd_op_valid(cmd_op_valid),
      .cmd_op_ready(cmd_op_ready),
      .cmd_op_item(cmd_op_item),
      .step_done(step_done),
      .step_more(step_more),
      .r_item(r_item),
      .mshr_hit(mshr_hit),
      .mshr_index(mshr_index),
      .own_hit(own_hit),
      .own_index(own_index),
      .other_dir_hit(other_dir_hit),
      .other_dir_index(other_dir_index),
      .follow_mask(follow_mask),
      .overflow_busy(overflow_busy),
      .free_found(free_found),
      .free_index(free_index),
      .free_count(free_count),
      .free_overflow_index(free_overflow_index),
      .free_overflow_count(free_overflow_count),
      .entry_sa(entry_sa),
      .entry_tenant(entry_tenant),
      .entry_dir(entry_dir),
      .entry_slot(entry_slot),
      .entry_command(entry_command),
      .entry_counted(entry_counted),
      .entry_count(entry_count),
      .entry_ending(entry_ending),
      .follow_marked(follow_marked),
      .end_ready(end_ready),
      .follow_take(follow_take),
      .follow_take_index(follow_take_index),
      .end_take(end_take),
      .end_take_index(end_take_index),
      .fill_done_valid(fill_done_valid),
      .fill_done_ready(fill_done_ready),
      .fill_done_index(fill_done_index),
      .fill_rec_valid(fill_rec_valid),
      .fill_tenant(fill_tenant),
      .fill_dir(fill_dir),
      .fill_error(fill_error),
      .fill_stale(fill_stale),
      .fill_event_free(fill_event_free),
      .unpin_q(unpin_q),
      .unpin_slot_q(unpin_slot_q),
      .occupancy_ok(occupancy_ok),
      .mshr_ok(mshr_ok),
      .overflow_ok(overflow_ok),
      .out_room(out_room),
      .wb_room_miss(wb_room_miss),
      .wb_room_retry(wb_push_ready),
      .wb_room_other(wb_room_other),
      .wb_room_command(wb_room_command),
      .old_free(old_free),
      .pending_nonempty(pending_nonempty),
      .versions(versions),
      .block_wb_valid(block_valid),
      .block_wb_sa(block_sa),
      .block_wb_set(block_set),
      .block_wb_room(block_room),
      .d_item(d_item),
      .d_done(d_done),
      .s_mshr_index(s_mshr_index),
      .out_push(out_push),
      .out_item(out_item),
      .alloc(alloc),
      .alloc_index(alloc_index),
      .alloc_slot(alloc_slot),
      .alloc_command(alloc_command),
      .alloc_locked(alloc_locked),
      .alloc_counted(alloc_counted),
      .alloc_follower(alloc_follower),
      .merge(merge),
      .merge_index(merge_index),
      .lock_join(lock_join),
      .to_lock(to_lock),
      .release_entry(release_entry),
      .release_index(release_index),
      .end_start(end_start),
      .end_index(end_index),
      .end_mark(end_mark),
      .end_again(end_again),
      .wb_push(wb_push),
      .wb_push_slot(wb_push_slot),
      .wb_push_sa(wb_push_sa),
      .wb_push_tenant(wb_push_tenant),
      .wb_push_deleted(wb_push_deleted),
      .grant_valid(grant_valid),
      .grant_slot(grant_slot),
      .grant_rec_valid(grant_rec_valid),
      .grant_from_fill(grant_from_fill),
      .grant_blocked(grant_blocked),
      .old_load(old_load),
      .old_load_count(old_load_count),
      .looked_up(looked_up),
      .pend_add(pend_add),
      .pend_take(pend_take),
      .pend_clear(pend_clear),
      .used_add(used_add),
      .used_drop(used_drop),
      .used_drop_tenant(used_drop_tenant),
      .occ_add(occ_add),
      .occ_add_tenant(occ_add_tenant),
      .occ_drop(occ_drop),
      .occ_drop_tenant(occ_drop_tenant),
      .overflow_add(overflow_add),
      .overflow_drop(overflow_drop),
      .overflow_drop_line(overflow_drop_line)
  );

  // ---------------------------------------------------------------------------------------------
  // Tenant counters and scheduler output

  mcx_cache_tenants u_tenants (
      .clk(clk),
      .rst_n(rst_n),
      .tenant_cfg(tenant_cfg),
      .query_tenant(r_item.tenant),
      .occupancy_ok(occupancy_ok),
      .mshr_ok(mshr_ok),
      .overflow_ok(overflow_ok),
      .retry_room(wb_room_other && free_overflow_count >= (MSHR_W + 1)'(3)),
      .d_done(d_done),
      .d_tenant(d_item.tenant),
      .d_dir(d_item.desc.pkt.dir),
      .pending_nonempty(pending_nonempty),
      .looked_up(looked_up),
      .pend_add(pend_add),
      .pend_take(pend_take),
      .pend_clear(pend_clear),
      .used_add(used_add),
      .used_drop(used_drop),
      .used_drop_tenant(used_drop_tenant),
      .occ_add(occ_add),
      .occ_add_tenant(occ_add_tenant),
      .occ_drop(occ_drop),
      .occ_drop_tenant(occ_drop_tenant),
      .overflow_add(overflow_add),
      .overflow_add_line(alloc_index),
      .overflow_drop(overflow_drop),
      .overflow_drop_line(overflow_drop_line),
      .out_push(out_push),
      .out_ready(out_ready),
      .out_room(out_room),
      .out_item(out_item),
      .enq(enq),
      .list_op(list_op),
      .looked_up_count(looked_up_count)
  );

endmodule
