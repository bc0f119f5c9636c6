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

    output logic [TENANTS-1:0][DIRS-1:0][LOOKED_UP_W-1:0] looked_up_count
);

  // Tag store
  set_t read_set;
  set_t read_set_next;
  logic [CACHE_WAYS-1:0] way_hit;
  sa_t read_sa;
  line_tag_t [CACHE_WAYS-1:0] set_tags;
  logic [CACHE_WAYS-1:0] set_pinned;
  logic [CACHE_WAYS-1:0][LRU_W-1:0] set_ages;
  logic [CACHE_WAYS-1:0] set_cold;
  logic overflow_hit;
  mshr_t overflow_index;
  slot_t slot_read;
  line_tag_t overflow_tag;
  line_tag_t overflow_found;
  logic [PIN_W-1:0] slot_pins;
  logic slot_unpinned;
  logic [SLOTS-1:0] versions;
  logic tag_write;
  slot_t tag_slot;
  line_tag_t tag_data;
  line_tag_t [CACHE_WAYS-1:0] tag_row;
  logic touch;
  slot_t touch_slot;
  logic touch_q;
  slot_t touch_slot_q;
  logic touch_pending;
  logic [CACHE_WAYS-1:0][LRU_W-1:0] read_ages;
  logic [CACHE_WAYS-1:0] read_cold;
  logic pin_add;
  slot_t pin_add_slot;
  logic [PIN_W-1:0] pin_add_count;
  logic pin_add_q;
  slot_t pin_add_slot_q;
  logic [PIN_W-1:0] pin_add_count_q;
  logic idle_tick;

  // Registers of misses
  logic mshr_hit;
  mshr_t mshr_index;
  logic [MSHRS-1:0] overflow_busy;
  mshr_t free_index;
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
  // verilator lint_on UNUSEDSIGNAL
  logic fill_done_valid;
  logic fill_done_ready;
  mshr_t fill_done_index;
  logic fill_rec_valid;
  logic fill_rec_owner;
  crypto_ctx_t fill_ctx;
  logic fill_error;

  // Write-back
  logic wb_push;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic wb_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic wb_room;
  slot_t wb_push_slot;
  sa_t wb_push_sa;
  logic wb_push_deleted;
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
  logic step_done;
  logic step_more;

  // Unpin, registered
  logic unpin_q;
  slot_t unpin_slot_q;
  logic unpin_version_q;

  // Overflow lines waiting to be freed
  logic [MSHRS-1:0] release_pending;
  logic [MSHRS-1:0] release_set;
  logic release_found;
  mshr_t release_pick;
  logic [MSHRS-1:0] unpin_release;

  // Lookup and retry inputs
  logic lookup_valid;
  logic lookup_take;
  pkt_desc_t lookup_desc;
  logic retry_valid;
  logic retry_take;
  pkt_desc_t retry_desc;

  // Stage registers
  logic r_valid;
  stage_item_t r_item;
  logic r_take;
  logic r_open;
  logic r_found;
  logic r_from_cmd;
  logic r_from_retry;
  logic r_from_lookup;
  logic r_advance;
  stage_item_t r_next;
  logic r_may_evict;
  logic r_room;
  logic mshr_room;
  logic d_valid;
  stage_item_t d_item;
  logic d_done;
  logic d_heavy;
  line_tag_t [CACHE_WAYS-1:0] s_tags;
  logic [CACHE_WAYS-1:0] s_way_hit;
  slot_t s_slot;
  line_tag_t s_overflow_tag;
  logic fwd_overflow;
  logic hit_done;
  logic [CACHE_WAYS-1:0] way_free;
  logic [CACHE_WAYS-1:0] way_mine;
  logic [CACHE_WAYS-1:0][CACHE_WAYS-1:0] way_older;
  way_count_t own_ways;
  logic s_set_ok;
  logic [CACHE_WAYS-1:0] s_free_q;
  logic [CACHE_WAYS-1:0] s_mine_q;
  logic [CACHE_WAYS-1:0][CACHE_WAYS-1:0] s_older_q;
  logic [CACHE_WAYS-1:0] s_cold_q;
  logic s_overflow_hit;
  mshr_t s_overflow_index;
  logic s_mshr_hit;
  mshr_t s_mshr_index;
  logic s_occupancy_ok;
  logic s_mshr_ok;
  logic occupancy_ok;
  logic mshr_ok;
  logic fwd_valid;
  slot_t fwd_slot;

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
  logic occ_drop;
  tenant_t occ_drop_tenant;
  logic pending_nonempty;

  // Idle time base
  logic [20:0] tick_count;
  logic fill_done_taken;

  // ---------------------------------------------------------------------------------------------
  // Units

  mcx_cache_skid u_lookup_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in(lookup),
      .out_valid(lookup_valid),
      .out_ready(lookup_take),
      .out_desc(lookup_desc)
  );

  mcx_cache_skid u_retry_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in(retry),
      .out_valid(retry_valid),
      .out_ready(retry_take),
      .out_desc(retry_desc)
  );

  mcx_cache_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .read_set(read_set),
      .read_set_next(read_set_next),
      .read_taken(r_take),
      .read_sa(read_sa),
      .set_tags(set_tags),
      .set_pinned(set_pinned),
      .set_ages(set_ages),
      .set_cold(set_cold),
      .overflow_hit(overflow_hit),
      .overflow_index(overflow_index),
      .overflow_found(overflow_found),
      .overflow_valid(overflow_busy),
      .overflow_line(r_item.desc.slot[MSHR_W-1:0]),
      .overflow_tag(overflow_tag),
      .pins_slot(s_slot),
      .slot_pins(slot_pins),
      .slot_unpinned(slot_unpinned),
      .versions(versions),
      .tag_write(tag_write && d_done),
      .tag_slot(tag_slot),
      .tag_data(tag_data),
      .tag_row(tag_row),
      .touch(touch_q),
      .touch_slot(touch_slot_q),
      .pin_add(pin_add_q),
      .pin_add_slot(pin_add_slot_q),
      .pin_add_count(pin_add_count_q),
      .pin_drop(unpin_q),
      .pin_drop_slot(unpin_slot_q),
      .idle_tick(idle_tick)
  );

  mcx_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(ctx_base),
      .ctx_epoch(ctx_epoch),
      .search_sa(r_item.sa),
      .search_hit(mshr_hit),
      .search_index(mshr_index),
      .overflow_busy(overflow_busy),
      .free_index(free_index),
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
      .merge(merge && d_done),
      .merge_index(s_mshr_index),
      .merge_dir(d_item.desc.pkt.dir),
      .lock_join(lock_join && d_done),
      .lock_join_index(s_mshr_index),
      .to_lock(to_lock && d_done),
      .to_lock_index(d_item.mshr),
      .release_entry(release_entry && d_done),
      .release_index(release_index),
      .entry_sa(entry_sa),
      .entry_tenant(entry_tenant),
      .entry_dir(entry_dir),
      .entry_slot(entry_slot),
      .entry_command(entry_command),
      .entry_counted(entry_counted),
      .entry_count(entry_count),
      .entry_valid(entry_valid),
      .wb_inflight(wb_inflight),
      .wb_sa(wb_sa),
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
      .fields_data(fill_fields_data),
      .done_valid(fill_done_valid),
      .done_ready(fill_done_ready),
      .done_index(fill_done_index),
      .done_rec_valid(fill_rec_valid),
      .done_rec_owner(fill_rec_owner),
      .done_ctx(fill_ctx),
      .done_error(fill_error),
      .mem(fill_mem)
  );

  mcx_cache_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(ctx_base),
      .push_valid(wb_push),
      .push_ready(wb_push_ready),
      .push_room(wb_room),
      .push_slot(wb_push_slot),
      .push_sa(wb_push_sa),
      .push_deleted(wb_push_deleted),
      .inflight(wb_inflight),
      .inflight_sa(wb_sa),
      .uncaptured(wb_uncaptured),
      .entry_slot(wb_slot),
      .idle(wb_idle),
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
      .wb_idle(wb_idle)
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

  assign fields_done = (seq_taken || slot_fill.seq_ready || !slot_fill.seq_valid) &&
      (stats_taken || slot_fill.stats_ready || !slot_fill.stats_valid) && fields_busy;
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

  // An update leaves the sequence and window alone
  assign slot_fill.seq_valid = fields_busy && !seq_taken && !(fields_from_cmd && cmd_fields_life_only);
  assign slot_fill.stats_valid = fields_busy && !stats_taken;
  assign slot_fill.slot = fields_from_cmd ? cmd_fields_slot : fill_fields_slot;
  assign slot_fill.sa = fields_from_cmd ? cmd_fields_sa : fill_fields_sa;
  assign slot_fill.dir = fields_from_cmd ? cmd_fields_dir : fill_fields_dir;
  assign slot_fill.from_record = !fields_from_cmd;
  assign slot_fill.life_only = fields_from_cmd && cmd_fields_life_only;
  assign slot_fill.seq = fields_from_cmd ? cmd_fields_data.seq : fill_fields_data.seq;
  assign slot_fill.window = fields_from_cmd ? cmd_fields_data.window : fill_fields_data.window;
  assign slot_fill.life = fields_from_cmd ? cmd_fields_data.life : fill_fields_data.life;
  assign slot_fill.stats = fields_from_cmd ? cmd_fields_data.stats : fill_fields_data.stats;
  assign slot_fill.limits = fields_from_cmd ? cmd_fields_data.limits : fill_fields_data.limits;

  // ---------------------------------------------------------------------------------------------
  // Unpin and overflow release

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unpin_q <= 1'b0;
    end else begin
      unpin_q <= unpin.valid;
    end
    unpin_slot_q <= unpin.slot;
    unpin_version_q <= unpin.version;
  end

  always_comb begin
    // Every unpin of an overflow line asks for a release, which frees it only at zero pins
    unpin_release = '0;
    if (unpin_q && unpin_slot_q >= SLOT_W'(CACHE_LINES)) begin
      unpin_release = MSHRS'(1) << unpin_slot_q[MSHR_W-1:0];
    end
    release_found = 1'b0;
    release_pick  = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (release_pending[m]) begin
        release_found = 1'b1;
        release_pick  = mshr_t'(m);
      end
    end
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
  // Read stage: one item a cycle, fills first, then commands, releases, retries and lookups

  assign mshr_room = free_overflow_count >= (MSHR_W + 1)'(3);

  // Choose the next item whether or not the stage opens, so the tag RAM address does not wait
  // for the decision
  always_comb begin
    r_next = '0;
    r_found = 1'b0;
    r_from_cmd = 1'b0;
    r_from_retry = 1'b0;
    r_from_lookup = 1'b0;
    r_next.kind = STAGE_LOOKUP;
    if (rst_n) begin
      if (fill_done_valid && !fill_done_taken) begin
        r_found = 1'b1;
        r_next.kind = STAGE_FILL;
        r_next.mshr = fill_done_index;
        r_next.sa = entry_sa[fill_done_index];
        r_next.set = set_of(entry_sa[fill_done_index]);
        r_next.tenant = entry_tenant[fill_done_index];
        r_next.desc.slot = entry_slot[fill_done_index];
      end else if (cmd_op_valid && (cmd_op_item.kind != STAGE_LOCK || mshr_room)) begin
        r_found = 1'b1;
        r_from_cmd = 1'b1;
        r_next = cmd_op_item;
      end else if (release_found) begin
        r_found = 1'b1;
        r_next.kind = STAGE_RELEASE;
        r_next.mshr = release_pick;
        r_next.desc.slot = SLOT_W'(CACHE_LINES) + SLOT_W'(release_pick);
      end else if (retry_valid && mshr_room) begin
        r_found = 1'b1;
        r_from_retry = 1'b1;
        r_next.retry = 1'b1;
        r_next.desc = retry_desc;
        r_next.sa = retry_desc.pkt.sa;
        r_next.tenant = retry_desc.pkt.tenant;
        r_next.set = set_of(retry_desc.pkt.sa);
      end else if (lookup_valid && mshr_room) begin
        r_found = 1'b1;
        r_from_lookup = 1'b1;
        r_next.desc = lookup_desc;
        r_next.sa = lookup_desc.pkt.sa;
        r_next.tenant = lookup_desc.pkt.tenant;
        r_next.set = set_of(lookup_desc.pkt.sa);
      end
    end
  end

  assign r_open = !r_valid || r_advance;
  assign r_take = r_found && r_open;
  assign cmd_op_ready = r_from_cmd && r_open;
  assign retry_take = r_from_retry && r_open;
  assign lookup_take = r_from_lookup && r_open;

  // A fill item is taken once, then waits in the fill unit until the decision stage acks it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_done_taken <= 1'b0;
    end else if (fill_done_ready) begin
      fill_done_taken <= 1'b0;
    end else if (r_take && r_next.kind == STAGE_FILL) begin
      fill_done_taken <= 1'b1;
    end
  end

  assign read_set = r_item.set;
  assign read_sa = r_item.sa;

  // The tag RAM answers a cycle after its address, so address it with the item that may be taken.
  // An item that stays keeps its row in the tag store.
  assign read_set_next = r_next.set;

  // Compare the set in the read stage, so the decision starts from registered hits, owners and
  // age order
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      way_hit[w] = set_tags[w].valid && set_tags[w].sa == r_item.sa;
      way_free[w] = set_tags[w].valid && !set_tags[w].filling && !set_tags[w].locked &&
          !set_pinned[w];
      way_mine[w] = set_tags[w].tenant == r_item.tenant;
      for (int u = 0; u < CACHE_WAYS; u++) begin
        way_older[w][u] = read_ages[u] > read_ages[w];
      end
    end
    own_ways = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      own_ways = own_ways + way_count_t'(set_tags[w].valid && set_tags[w].tenant == r_item.tenant);
    end
  end

  // Lookups and locks look at the line of their MSHR or overflow hit, other items at their own slot
  assign slot_read = r_item.kind != STAGE_LOOKUP && r_item.kind != STAGE_LOCK ? r_item.desc.slot :
      mshr_hit ? entry_slot[mshr_index] : SLOT_W'(CACHE_LINES) + SLOT_W'(overflow_index);

  // Let an item into the decision stage only with room for all it can push, so that stage never
  // stalls. Every item may enqueue, and one without a hit may evict.
  assign r_may_evict = r_item.kind == STAGE_RELEASE || r_item.kind == STAGE_EVICT ||
      r_item.kind == STAGE_FLUSH || ((r_item.kind == STAGE_LOOKUP || r_item.kind == STAGE_LOCK) &&
      !mshr_hit && !overflow_hit && way_hit == '0);
  assign r_room = out_room && (wb_room || !r_may_evict) &&
      (r_item.kind != STAGE_UPDATE || old_free);

  // Hold the read stage one cycle behind an item that changes tags, so it reads them afresh
  assign r_advance = r_valid && r_room && (!d_valid || !d_heavy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      release_pending <= '0;
    end else begin
      if (r_take) begin
        r_valid <= 1'b1;
      end else if (r_advance) begin
        r_valid <= 1'b0;
      end
      release_pending <= (release_pending & ~((r_take && r_next.kind == STAGE_RELEASE) ?
                                               MSHRS'(1) << release_pick : '0)) |
          (d_done ? release_set : '0) |
          unpin_release;
    end
    if (r_take) begin
      r_item <= r_next;
    end
  end

  // Age and pin updates, one cycle after the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_q   <= 1'b0;
      pin_add_q <= 1'b0;
    end else begin
      touch_q   <= touch && d_done;
      pin_add_q <= pin_add && d_done;
    end
    touch_slot_q <= touch_slot;
    pin_add_slot_q <= pin_add_slot;
    pin_add_count_q <= pin_add_count;
  end

  // Fold the pending age update into the set read, so the snapshot sees it
  assign touch_pending = touch_q && touch_slot_q < SLOT_W'(CACHE_LINES) &&
      touch_slot_q[SLOT_W-2:CACHE_WAY_W] == read_set;

  always_comb begin
    read_ages = set_ages;
    read_cold = set_cold;
    if (touch_pending) begin
      read_ages = lru_touch(set_ages, touch_slot_q[CACHE_WAY_W-1:0]);
      read_cold[touch_slot_q[CACHE_WAY_W-1:0]] = 1'b0;
    end
  end

  // A lookup hit, which pins and touches its line but does not hold the read stage
  assign hit_done = d_valid && d_done && touch && pin_add && !d_heavy;

  // Snapshot for the decision stage. An item stays there for exactly one cycle, so the snapshot is
  // taken every cycle and only its valid bit follows the read stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      fwd_valid <= 1'b0;
      fwd_overflow <= 1'b0;
    end else begin
      d_valid <= r_advance;

      // Record a hit in the set or on the overflow line of the item that follows it
      fwd_valid <= hit_done && touch_slot < SLOT_W'(CACHE_LINES) &&
          touch_slot[SLOT_W-2:CACHE_WAY_W] == r_item.set;
      fwd_overflow <= hit_done && touch_slot >= SLOT_W'(CACHE_LINES);
    end
  end

  always_ff @(posedge clk) begin
    fwd_slot <= touch_slot;
    d_item <= r_item;
    s_tags <= set_tags;
    s_way_hit <= way_hit;
    s_slot <= slot_read;
    // The line of an MSHR hit is the SA's own, so the search finds an overflow one
    s_overflow_tag <= r_item.kind == STAGE_LOOKUP || r_item.kind == STAGE_LOCK ? overflow_found :
        overflow_tag;
    s_free_q <= way_free;
    s_mine_q <= way_mine;
    s_older_q <= way_older;
    s_cold_q <= read_cold;
    s_overflow_hit <= overflow_hit;
    s_overflow_index <= overflow_index;
    s_mshr_hit <= mshr_hit;
    s_mshr_index <= mshr_index;
    s_set_ok <= own_ways < set_way_limit;
    s_occupancy_ok <= occupancy_ok;
    s_mshr_ok <= mshr_ok;
  end

  // ---------------------------------------------------------------------------------------------
  // Decision stage

  mcx_cache_decide u_decide (
      .d_valid(d_valid),
      .d_item(d_item),
      .s_tags_q(s_tags),
      .s_way_hit(s_way_hit),
      .s_free_q(s_free_q),
      .s_mine_q(s_mine_q),
      .s_older_q(s_older_q),
      .s_cold_q(s_cold_q),
      .s_overflow_hit(s_overflow_hit),
      .s_overflow_index(s_overflow_index),
      .s_mshr_hit(s_mshr_hit),
      .s_mshr_index(s_mshr_index),
      .s_set_ok(s_set_ok),
      .s_occupancy_ok(s_occupancy_ok),
      .s_mshr_ok(s_mshr_ok),
      .pending_nonempty(pending_nonempty),
      .fwd_valid(fwd_valid),
      .fwd_way(fwd_slot[CACHE_WAY_W-1:0]),
      .s_slot(s_slot),
      .s_overflow_tag(s_overflow_tag),
      .fwd_overflow(fwd_overflow && fwd_slot == s_slot),
      .slot_pins(slot_pins),
      .slot_unpinned(slot_unpinned),
      .entry_tenant(entry_tenant),
      .entry_dir(entry_dir),
      .entry_slot(entry_slot),
      .entry_command(entry_command),
      .entry_counted(entry_counted),
      .entry_count(entry_count),
      .free_index(free_index),
      .free_overflow_index(free_overflow_index),
      .fill_rec_valid(fill_rec_valid),
      .fill_rec_owner(fill_rec_owner),
      .unpin_q(unpin_q),
      .unpin_slot_q(unpin_slot_q),
      .d_done(d_done),
      .d_heavy(d_heavy),
      .step_done(step_done),
      .step_more(step_more),
      .fill_done_ready(fill_done_ready),
      .out_push(out_push),
      .out_item(out_item),
      .tag_write(tag_write),
      .tag_slot(tag_slot),
      .tag_data(tag_data),
      .tag_row(tag_row),
      .touch(touch),
      .touch_slot(touch_slot),
      .pin_add(pin_add),
      .pin_add_slot(pin_add_slot),
      .pin_add_count(pin_add_count),
      .alloc(alloc),
      .alloc_index(alloc_index),
      .alloc_slot(alloc_slot),
      .alloc_command(alloc_command),
      .alloc_locked(alloc_locked),
      .alloc_counted(alloc_counted),
      .merge(merge),
      .lock_join(lock_join),
      .to_lock(to_lock),
      .release_entry(release_entry),
      .release_index(release_index),
      .release_set(release_set),
      .wb_push(wb_push),
      .wb_push_slot(wb_push_slot),
      .wb_push_sa(wb_push_sa),
      .wb_push_deleted(wb_push_deleted),
      .grant_valid(grant_valid),
      .grant_slot(grant_slot),
      .grant_rec_valid(grant_rec_valid),
      .grant_from_fill(grant_from_fill),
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
      .occ_drop(occ_drop),
      .occ_drop_tenant(occ_drop_tenant)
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
      .occ_drop(occ_drop),
      .occ_drop_tenant(occ_drop_tenant),
      .out_push(out_push),
      .out_ready(out_ready),
      .out_room(out_room),
      .out_item(out_item),
      .enq(enq),
      .list_op(list_op),
      .looked_up_count(looked_up_count)
  );

endmodule
