// Tag read and decision stages
module mcx_cache_read
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CACHE_WAY_W:0] set_way_limit,
    input logic                 idle_tick,

    mcx_desc_if.sink lookup,
    mcx_desc_if.sink retry,

    // Commands
    input  logic        cmd_op_valid,
    output logic        cmd_op_ready,
    input  stage_item_t cmd_op_item,
    output logic        step_done,
    output logic        step_more,

    // Miss registers and their search by the item in the read stage
    output stage_item_t r_item,
    input logic mshr_hit,
    input mshr_t mshr_index,
    input logic own_hit,
    input mshr_t own_index,
    input logic other_dir_hit,
    input mshr_t other_dir_index,
    input logic [MSHRS-1:0] follow_mask,
    output logic [MSHRS-1:0] overflow_busy,
    input logic free_found,
    input mshr_t free_index,
    input logic [MSHR_W:0] free_count,
    input mshr_t free_overflow_index,
    input logic [MSHR_W:0] free_overflow_count,
    input sa_t [MSHRS-1:0] entry_sa,
    input tenant_t [MSHRS-1:0] entry_tenant,
    input dir_e [MSHRS-1:0] entry_dir,
    input slot_t [MSHRS-1:0] entry_slot,
    input logic [MSHRS-1:0] entry_command,
    input logic [MSHRS-1:0] entry_counted,
    input logic [MSHRS-1:0][LIST_COUNT_W-1:0] entry_count,
    input logic [MSHRS-1:0] entry_ending,

    // Followers to release and ending leaders to close
    input  logic [MSHRS-1:0] follow_marked,
    input  logic [MSHRS-1:0] end_ready,
    output logic             follow_take,
    output mshr_t            follow_take_index,
    output logic             end_take,
    output mshr_t            end_take_index,

    // Completed fills
    input  logic  fill_done_valid,
    output logic  fill_done_ready,
    input  mshr_t fill_done_index,
    input  logic    fill_rec_valid,
    input  tenant_t fill_tenant,
    input  dir_e    fill_dir,
    input  logic  fill_error,
    input  logic  fill_stale,
    input  logic  fill_event_free,

    // Unpin, registered
    input logic  unpin_q,
    input slot_t unpin_slot_q,

    // Room downstream and tenant state
    input logic occupancy_ok,
    input logic mshr_ok,
    input logic overflow_ok,
    input logic out_room,
    input logic wb_room_miss,
    input logic wb_room_retry,
    input logic wb_room_other,
    input logic wb_room_command,
    input logic old_free,
    input logic pending_nonempty,

    // Line versions for dispatch
    output logic [SLOTS-1:0] versions,

    // Blocked SA updates
    input  logic block_wb_valid,
    input  sa_t  block_wb_sa,
    input  logic block_wb_set,
    output logic block_wb_room,

    // Item in the decision stage
    output stage_item_t d_item,
    output logic d_done,
    output mshr_t s_mshr_index,

    // Scheduler output
    output logic        out_push,
    output sched_item_t out_item,

    // Miss register updates
    output logic  alloc,
    output mshr_t alloc_index,
    output slot_t alloc_slot,
    output logic  alloc_command,
    output logic  alloc_locked,
    output logic  alloc_counted,
    output logic  alloc_follower,
    output logic  merge,
    output mshr_t merge_index,
    output logic  lock_join,
    output logic  to_lock,
    output logic  release_entry,
    output mshr_t release_index,
    output logic  end_start,
    output mshr_t end_index,
    output logic [MSHRS-1:0] end_mark,
    output logic  end_again,

    // Write-back of a victim
    output logic    wb_push,
    output slot_t   wb_push_slot,
    output sa_t     wb_push_sa,
    output tenant_t wb_push_tenant,
    output logic    wb_push_deleted,

    // Command results
    output logic grant_valid,
    output slot_t grant_slot,
    output logic grant_rec_valid,
    output logic grant_from_fill,
    output logic grant_blocked,
    output logic old_load,
    output logic [PIN_W-1:0] old_load_count,

    // Tenant counter updates
    output logic    looked_up,
    output logic    pend_add,
    output logic    pend_take,
    output logic    pend_clear,
    output logic    used_add,
    output logic    used_drop,
    output tenant_t used_drop_tenant,
    output logic    occ_add,
    output tenant_t occ_add_tenant,
    output logic    occ_drop,
    output tenant_t occ_drop_tenant,
    output logic    overflow_add,
    output logic    overflow_drop,
    output mshr_t   overflow_drop_line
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

  // Overflow lines waiting to be freed
  logic [MSHRS-1:0] release_pending;
  logic [MSHRS-1:0] release_set;
  logic release_found;
  mshr_t release_pick;

  // Followers and ending leaders
  logic follow_found;
  mshr_t follow_pick;
  logic end_found;
  mshr_t end_pick;
  logic s_own_hit;
  mshr_t s_own_index;
  logic s_other_dir_hit;
  mshr_t s_other_dir_index;
  logic [MSHRS-1:0] s_follow_mask;
  logic s_follow_any;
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
  logic r_take;
  logic r_open;
  logic r_found;
  logic r_from_cmd;
  logic r_from_retry;
  logic r_from_lookup;
  logic r_advance;
  stage_item_t r_next;
  logic cmd_wb_ok;
  logic r_room;
  logic mshr_room;
  logic d_valid;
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
  logic s_mshr_ending;
  logic s_occupancy_ok;
  logic s_mshr_ok;
  logic s_overflow_ok;
  logic item_blocked;
  logic blocked_busy;
  logic s_blocked;
  logic fwd_valid;
  slot_t fwd_slot;
  logic fill_done_taken;

  // ---------------------------------------------------------------------------------------------
  // Inputs and tag store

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

  mcx_cache_blocked u_blocked (
      .clk(clk),
      .rst_n(rst_n),
      .take(r_take),
      .take_sa(r_next.sa),
      .item_sa(r_item.sa),
      .item_blocked(item_blocked),
      .busy(blocked_busy),
      .wb_valid(block_wb_valid),
      .wb_sa(block_wb_sa),
      .wb_block(block_wb_set),
      .wb_room(block_wb_room),
      .clear_valid(d_done && d_item.kind == STAGE_INSTALL),
      .clear_sa(d_item.sa)
  );

  // ---------------------------------------------------------------------------------------------
  // Overflow release

  always_comb begin
    // Every unpin of an overflow line asks for a release, which frees it only at zero pins
    unpin_release = '0;
    if (unpin_q && unpin_slot_q >= SLOT_W'(CACHE_LINES)) begin
      unpin_release = MSHRS'(1) << unpin_slot_q[MSHR_W-1:0];
    end
    release_found = 1'b0;
    release_pick  = '0;
    follow_found = 1'b0;
    follow_pick = '0;
    end_found = 1'b0;
    end_pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (release_pending[m]) begin
        release_found = 1'b1;
        release_pick  = mshr_t'(m);
      end
      if (follow_marked[m]) begin
        follow_found = 1'b1;
        follow_pick  = mshr_t'(m);
      end
      if (end_ready[m]) begin
        end_found = 1'b1;
        end_pick  = mshr_t'(m);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read stage: one item a cycle, fills first, then followers and leader ends, commands,
  // releases, retries and lookups

  assign mshr_room = free_overflow_count >= (MSHR_W + 1)'(3);

  // Hold a lock back while its SA has an ending leader, or a fill or unlock of its SA that may
  // start one is in the read or decision stage. A lock never joins an ending leader, so the leader
  // ends without a grant.
  logic lock_ending;

  always_comb begin
    lock_ending = (r_valid && r_item.sa == cmd_op_item.sa &&
                   (r_item.kind == STAGE_FILL || r_item.kind == STAGE_UNLOCK)) ||
        (d_valid && d_item.sa == cmd_op_item.sa &&
         (d_item.kind == STAGE_FILL || d_item.kind == STAGE_UNLOCK));
    for (int m = 0; m < MSHRS; m++) begin
      if (entry_ending[m] && entry_sa[m] == cmd_op_item.sa) begin
        lock_ending = 1'b1;
      end
    end
  end

  // Items other than new lookups enter only with a write-back entry and an MSHR sure to be free at
  // their decision, so the read stage never waits for one and a retry never parks again for want
  // of them. Parking again would put the packet behind later packets of its SA.
  always_comb begin
    case (cmd_op_item.kind)
      STAGE_LOCK: cmd_wb_ok = wb_room_other;
      STAGE_EVICT, STAGE_FLUSH: cmd_wb_ok = wb_room_command;
      default: cmd_wb_ok = 1'b1;
    endcase
  end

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
      if (fill_done_valid && !fill_done_taken && (fill_event_free || !fill_error)) begin
        r_found = 1'b1;
        r_next.kind = STAGE_FILL;
        r_next.mshr = fill_done_index;
        r_next.sa = entry_sa[fill_done_index];
        r_next.set = set_of(entry_sa[fill_done_index]);
        r_next.tenant = entry_tenant[fill_done_index];
        r_next.desc.slot = entry_slot[fill_done_index];
      end else if (follow_found) begin
        r_found = 1'b1;
        r_next.kind = STAGE_FOLLOW;
        r_next.mshr = follow_pick;
        r_next.sa = entry_sa[follow_pick];
        r_next.set = set_of(entry_sa[follow_pick]);
        r_next.tenant = entry_tenant[follow_pick];
        r_next.desc.slot = entry_slot[follow_pick];
      end else if (end_found) begin
        r_found = 1'b1;
        r_next.kind = STAGE_END;
        r_next.mshr = end_pick;
        r_next.sa = entry_sa[end_pick];
        r_next.set = set_of(entry_sa[end_pick]);
        r_next.tenant = entry_tenant[end_pick];
        r_next.desc.slot = entry_slot[end_pick];
      end else if (cmd_op_valid && (cmd_op_item.kind != STAGE_LOCK || (mshr_room && !lock_ending)) &&
                   cmd_wb_ok) begin
        r_found = 1'b1;
        r_from_cmd = 1'b1;
        r_next = cmd_op_item;
      end else if (release_found && wb_room_other) begin
        r_found = 1'b1;
        r_next.kind = STAGE_RELEASE;
        r_next.mshr = release_pick;
        r_next.desc.slot = SLOT_W'(CACHE_LINES) + SLOT_W'(release_pick);
      end else if (retry_valid && mshr_room && wb_room_other) begin
        r_found = 1'b1;
        r_from_retry = 1'b1;
        r_next.retry = 1'b1;
        r_next.desc = retry_desc;
        r_next.sa = retry_desc.pkt.sa;
        r_next.tenant = retry_desc.pkt.tenant;
        r_next.set = set_of(retry_desc.pkt.sa);
      end else if (lookup_valid) begin
        r_found = 1'b1;
        r_from_lookup = 1'b1;
        r_next.desc = lookup_desc;
        r_next.sa = lookup_desc.pkt.sa;
        r_next.tenant = lookup_desc.pkt.tenant;
        r_next.set = set_of(lookup_desc.pkt.sa);
      end
    end
  end

  // The blocked store takes its read port for its sweep and its updates, and the stage waits
  assign r_open = (!r_valid || r_advance) && !blocked_busy;
  assign r_take = r_found && r_open;
  assign cmd_op_ready = r_from_cmd && r_open;
  assign retry_take = r_from_retry && r_open;
  assign lookup_take = r_from_lookup && r_open;
  assign follow_take = r_take && r_next.kind == STAGE_FOLLOW;
  assign follow_take_index = follow_pick;
  assign end_take = r_take && r_next.kind == STAGE_END;
  assign end_take_index = end_pick;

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

  // Let an item into the decision stage only with room for all it can enqueue, so that stage never
  // stalls. A lookup that would find no write-back entry parks there instead.
  assign r_room = out_room && (r_item.kind != STAGE_UPDATE || old_free);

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
    s_mshr_ending <= mshr_hit && entry_ending[mshr_index];
    s_own_hit <= own_hit;
    s_own_index <= own_index;
    s_other_dir_hit <= other_dir_hit;
    s_other_dir_index <= other_dir_index;
    s_follow_mask <= follow_mask;
    s_follow_any <= |follow_mask;
    s_set_ok <= own_ways < set_way_limit;
    s_occupancy_ok <= occupancy_ok;
    s_mshr_ok <= mshr_ok;
    s_overflow_ok <= overflow_ok;
    s_blocked <= item_blocked;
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
      .s_mshr_ending(s_mshr_ending),
      .s_own_hit(s_own_hit),
      .s_own_index(s_own_index),
      .s_other_dir_hit(s_other_dir_hit),
      .s_other_dir_index(s_other_dir_index),
      .s_follow_mask(s_follow_mask),
      .s_follow_any(s_follow_any),
      .s_set_ok(s_set_ok),
      .s_occupancy_ok(s_occupancy_ok),
      .s_mshr_ok(s_mshr_ok),
      .s_overflow_ok(s_overflow_ok),
      .s_blocked(s_blocked),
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
      .free_found(free_found),
      .free_index(free_index),
      .free_overflow_found(free_overflow_count != '0),
      .mshr_spare(free_count >= (MSHR_W + 1)'(3)),
      .overflow_spare(mshr_room),
      .free_overflow_index(free_overflow_index),
      .fill_rec_valid(fill_rec_valid),
      .fill_tenant(fill_tenant),
      .fill_dir(fill_dir),
      .fill_error(fill_error),
      .fill_stale(fill_stale),
      .wb_room_miss(wb_room_miss),
      .wb_room_retry(wb_room_retry),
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
      .alloc_follower(alloc_follower),
      .merge(merge),
      .merge_index(merge_index),
      .lock_join(lock_join),
      .to_lock(to_lock),
      .release_entry(release_entry),
      .release_index(release_index),
      .release_set(release_set),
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

endmodule
