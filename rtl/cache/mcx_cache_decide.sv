// Context cache decision stage
module mcx_cache_decide
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    // Item and its set as read a cycle earlier
    input logic                                         d_valid,
    input stage_item_t                                  d_item,
    input line_tag_t   [CACHE_WAYS-1:0]                 s_tags_q,
    input logic        [CACHE_WAYS-1:0]                 s_way_hit,
    input logic        [CACHE_WAYS-1:0]                 s_free_q,
    input logic        [CACHE_WAYS-1:0]                 s_mine_q,
    input logic        [CACHE_WAYS-1:0][CACHE_WAYS-1:0] s_older_q,
    input logic        [CACHE_WAYS-1:0]                 s_cold_q,
    input logic                                         s_overflow_hit,
    input mshr_t                                        s_overflow_index,
    input logic                                         s_mshr_hit,
    input mshr_t                                        s_mshr_index,
    input logic                                         s_mshr_ending,
    input logic                                         s_own_hit,
    input mshr_t                                        s_own_index,
    input logic                                         s_other_dir_hit,
    input mshr_t                                        s_other_dir_index,
    input logic        [MSHRS-1:0]                      s_follow_mask,
    input logic                                         s_follow_any,
    input logic                                         s_set_ok,
    input logic                                         s_occupancy_ok,
    input logic                                         s_mshr_ok,
    input logic                                         s_overflow_ok,
    input logic                                         s_blocked,
    input logic                                         pending_nonempty,

    // Way of the previous hit in this set, not yet in the snapshot
    input logic fwd_valid,
    input way_t fwd_way,

    // Slot of the item and its overflow tag, both taken in the read stage, and its pins read live
    input slot_t                 s_slot,
    input line_tag_t             s_overflow_tag,
    input logic                  fwd_overflow,
    input logic      [PIN_W-1:0] slot_pins,
    input logic                  slot_unpinned,

    // Miss registers
    input tenant_t [MSHRS-1:0]                   entry_tenant,
    input dir_e    [MSHRS-1:0]                   entry_dir,
    input slot_t   [MSHRS-1:0]                   entry_slot,
    input logic    [MSHRS-1:0]                   entry_command,
    input logic    [MSHRS-1:0]                   entry_counted,
    input logic    [MSHRS-1:0][LIST_COUNT_W-1:0] entry_count,
    input logic                                  free_found,
    input mshr_t                                 free_index,
    input logic                                  free_overflow_found,
    input logic                                  mshr_spare,
    input logic                                  overflow_spare,
    input mshr_t                                 free_overflow_index,
    input logic                                  fill_rec_valid,
    input tenant_t                               fill_tenant,
    input dir_e                                  fill_dir,
    input logic                                  fill_error,
    input logic                                  fill_stale,

    // Write-back entries free for a new miss, and for a retried one
    input logic wb_room_miss,
    input logic wb_room_retry,

    // Unpin in this cycle
    input logic  unpin_q,
    input slot_t unpin_slot_q,

    // Completion of the item
    output logic d_done,
    output logic d_heavy,
    output logic step_done,
    output logic step_more,
    output logic fill_done_ready,

    // Scheduler output
    output logic        out_push,
    output sched_item_t out_item,

    // Tag, use and pin updates
    output logic                       tag_write,
    output slot_t                      tag_slot,
    output line_tag_t                  tag_data,
    output line_tag_t [CACHE_WAYS-1:0] tag_row,
    output logic                       touch,
    output slot_t                      touch_slot,
    output logic                       pin_add,
    output slot_t                      pin_add_slot,
    output logic      [     PIN_W-1:0] pin_add_count,

    // Miss register updates
    output logic alloc,
    output mshr_t alloc_index,
    output slot_t alloc_slot,
    output logic alloc_command,
    output logic alloc_locked,
    output logic alloc_counted,
    output logic alloc_follower,
    output logic merge,
    output mshr_t merge_index,
    output logic lock_join,
    output logic to_lock,
    output logic release_entry,
    output mshr_t release_index,
    output logic [MSHRS-1:0] release_set,

    // End of a leader with followers
    output logic end_start,
    output mshr_t end_index,
    output logic [MSHRS-1:0] end_mark,
    output logic end_again,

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

  // Fold the hit of the previous cycle into the snapshot. It made its way dirty and pinned, so the
  // way is no candidate and its new age cannot change the order of the others.
  line_tag_t [CACHE_WAYS-1:0] s_tags;
  logic [CACHE_WAYS-1:0] fwd_pinned;

  always_comb begin
    s_tags = s_tags_q;
    fwd_pinned = '0;
    if (fwd_valid) begin
      s_tags[fwd_way].dirty = 1'b1;
      fwd_pinned[fwd_way]   = 1'b1;
    end
  end

  // Tag of the item's slot: a way of its own set, or an overflow line
  logic slot_in_set;
  line_tag_t overflow_tag;
  line_tag_t slot_tag;

  always_comb begin
    overflow_tag = s_overflow_tag;
    if (fwd_overflow) begin
      overflow_tag.dirty = 1'b1;
    end
  end

  assign slot_in_set = s_slot < SLOT_W'(CACHE_LINES);
  assign slot_tag = slot_in_set ? s_tags[s_slot[CACHE_WAY_W-1:0]] : overflow_tag;

  // Hit and victim candidates
  logic [CACHE_WAYS-1:0] way_hit;
  logic set_hit;
  way_t hit_way;
  logic hit;
  slot_t hit_slot;
  line_tag_t hit_tag;
  logic [CACHE_WAYS-1:0] way_free;
  logic [CACHE_WAYS-1:0] way_own;
  logic [CACHE_WAYS-1:0] way_other_cold;
  logic [CACHE_WAYS-1:0] way_flush;
  logic [CACHE_WAY_W:0] flush_matches;
  logic set_ok;
  logic victim_way_found;
  way_t victim_way;
  logic victim_free_way;
  way_t own_oldest;
  logic own_found;
  way_t other_oldest;
  logic other_found;
  way_t invalid_way;
  logic invalid_found;
  way_t flush_way;
  // verilator lint_off UNUSEDSIGNAL
  // Only the write-back fields of a victim are read
  line_tag_t victim_tag;
  // verilator lint_on UNUSEDSIGNAL
  slot_t victim_slot;
  mshr_t victim_mshr;
  logic [CACHE_WAYS-1:0] way_dirty;
  logic victim_maybe_dirty;
  logic wb_short;
  logic mshr_short;
  logic overflow_short;

  // Row w of the age order marks the ways older than way w
  function automatic way_t oldest(input logic [CACHE_WAYS-1:0] mask,
                                  input logic [CACHE_WAYS-1:0][CACHE_WAYS-1:0] older);
    way_t pick;
    pick = '0;
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      logic is_oldest;
      is_oldest = mask[w] && (mask & older[w]) == '0;
      if (is_oldest) begin
        pick = way_t'(w);
      end
    end
    return pick;
  endfunction

  always_comb begin
    set_hit = 1'b0;
    hit_way = '0;
    flush_matches = '0;
    invalid_found = 1'b0;
    invalid_way = '0;
    flush_way = '0;
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      way_hit[w] = s_way_hit[w];
      way_free[w] = s_free_q[w] && !fwd_pinned[w];
      way_own[w] = way_free[w] && s_mine_q[w];
      way_other_cold[w] = way_free[w] && !s_mine_q[w] && s_cold_q[w];
      way_flush[w] = way_own[w];
      if (way_hit[w]) begin
        set_hit = 1'b1;
        hit_way = way_t'(w);
      end
      if (!s_tags[w].valid) begin
        invalid_found = 1'b1;
        invalid_way   = way_t'(w);
      end
      if (way_flush[w]) begin
        flush_way = way_t'(w);
      end
    end
    for (int w = 0; w < CACHE_WAYS; w++) begin
      flush_matches = flush_matches + (CACHE_WAY_W + 1)'(way_flush[w]);
    end
    own_found = |way_own;
    other_found = |way_other_cold;
    own_oldest = oldest(way_own, s_older_q);
    other_oldest = oldest(way_other_cold, s_older_q);
    set_ok = s_set_ok;
    hit = set_hit || s_overflow_hit;
    hit_slot = set_hit ? {1'b0, d_item.set, hit_way} : SLOT_W'(CACHE_LINES) + SLOT_W'(s_overflow_index);
    hit_tag = set_hit ? s_tags[hit_way] : slot_tag;

    // Victim order: invalid way, own LRU way, another tenant's cold way, overflow line
    victim_way_found = 1'b1;
    victim_free_way = 1'b0;
    victim_way = invalid_way;
    if (invalid_found && s_occupancy_ok && set_ok) begin
      victim_free_way = 1'b1;
    end else if (own_found) begin
      victim_way = own_oldest;
    end else if (other_found && s_occupancy_ok && set_ok) begin
      victim_way = other_oldest;
    end else begin
      victim_way_found = 1'b0;
    end
    victim_tag = s_tags[victim_way];

    // Whether any way of the victim's kind is dirty, known before the oldest is picked
    for (int w = 0; w < CACHE_WAYS; w++) begin
      way_dirty[w] = s_tags[w].dirty;
    end
    victim_maybe_dirty = victim_way_found && !victim_free_way &&
        (own_found ? |(way_own & way_dirty) : |(way_other_cold & way_dirty));
    victim_mshr = victim_way_found ? free_index : free_overflow_index;
    victim_slot = victim_way_found ? {1'b0, d_item.set, victim_way} :
        SLOT_W'(CACHE_LINES) + SLOT_W'(free_overflow_index);
  end

  // Decision
  logic item_apply;
  logic need_out;
  logic need_wb;
  logic slot_is_line;
  logic slot_free;
  logic miss;
  logic splice;
  logic splice_drop;
  drop_reason_e splice_reason;
  mshr_t splice_mshr;
  logic [LIST_COUNT_W-1:0] splice_count;
  logic follow_last;
  logic evict;
  slot_t evict_slot;
  line_tag_t evict_tag;
  logic fill_gone;
  logic unlock_drop;
  logic follow;
  logic follow_short;
  logic fill_kept;
  logic fill_free;
  logic fill_lease;
  logic leader_end;
  logic list_invalid;
  logic list_foreign;
  mshr_t list_mshr;

  assign item_apply = d_item.desc.action == ACTION_APPLY;
  assign slot_is_line = d_item.desc.slot < SLOT_W'(CACHE_LINES);
  assign slot_free = slot_tag.valid && !slot_tag.filling && !slot_tag.locked && slot_unpinned;

  assign splice_count = entry_count[splice_mshr];

  // A follower is the last of its SA
  assign follow_last = (s_follow_mask & ~(MSHRS'(1) << d_item.mshr)) == '0;

  // A packet fill that waited on a failed write-back of its SA read a stale record, so it is
  // freed like a failed read, without an event. So is a packet fill of a blocked SA.
  assign fill_gone = fill_error || ((fill_stale || s_blocked) && !entry_command[d_item.mshr]);

  // A command leaves no line of a blocked SA behind, unless it deleted the SA and the line must
  // carry the delete to memory
  assign unlock_drop = !slot_tag.rec_valid || (s_blocked && !slot_tag.deleted && !slot_tag.dirty);

  // A new miss whose victim may need a write-back entry and finds none waits on the pending list,
  // as if its tenant were at its MSHR cap, and so does one that leaves fewer than three MSHRs free.
  // The entries and MSHRs kept back serve retries and commands, so new misses never lock a parked
  // tenant out. The dirty test looks at every way the victim may be, to keep the oldest-way search
  // off the path to the pending counters.
  assign wb_short = victim_maybe_dirty && !(d_item.retry ? wb_room_retry : wb_room_miss);
  assign follow_short = !(d_item.retry ? free_found : mshr_spare);
  assign mshr_short = s_mshr_hit ? follow_short : victim_way_found ?
      !(d_item.retry ? free_found : mshr_spare) :
      !(d_item.retry ? free_overflow_found : overflow_spare);

  // An ending leader takes no new follower, so its set of followers only shrinks. Its line's tag
  // is final, so a lookup without a list of its own there is judged as a hit.
  logic mshr_open;
  assign mshr_open = s_mshr_hit && !s_mshr_ending;

  // A leader with followers that ends keeps its entry and its line's lock until every follower
  // has been released, so the line stays put while their lists are judged against it
  assign leader_end = s_follow_any && !(d_item.kind == STAGE_FILL && entry_command[d_item.mshr]);

  // The record of a fill is used unless it failed, is stale or belongs to a blocked SA
  assign fill_kept = fill_rec_valid && !fill_gone;
  assign fill_free = fill_gone && !entry_command[d_item.mshr] && !leader_end;

  // A fill of a usable outbound record writes a lease, so the line starts dirty. Its eviction
  // then writes the next sequence number back, else the next fill would lease past the gap.
  assign fill_lease = fill_kept && !s_blocked && fill_dir == DIR_OUT;

  // A list spliced after its fill is judged against the line as it stands
  assign list_mshr = d_item.kind == STAGE_UNLOCK ? s_mshr_index : d_item.mshr;
  assign list_invalid = unlock_drop;
  assign list_foreign = slot_tag.tenant != entry_tenant[list_mshr];

  // A new miss into an overflow line parks while its tenant holds as many overflow lines as its
  // MSHR cap. A retry was picked only below that cap, and parking it again would reorder its SA.
  assign overflow_short = !victim_way_found && !d_item.retry && !s_overflow_ok;

  always_comb begin
    need_out = 1'b0;
    need_wb = 1'b0;
    out_item = '0;
    out_item.desc = d_item.desc;
    out_item.list = LIST_QUEUE;
    out_item.tenant = d_item.tenant;
    out_item.dir = d_item.desc.pkt.dir;
    tag_write = 1'b0;
    tag_slot = d_item.desc.slot;
    tag_data = slot_tag;
    touch = 1'b0;
    touch_slot = hit_slot;
    pin_add = 1'b0;
    pin_add_slot = hit_slot;
    pin_add_count = PIN_W'(1);
    alloc = 1'b0;
    alloc_index = victim_mshr;
    alloc_slot = victim_slot;
    alloc_command = 1'b0;
    alloc_locked = 1'b0;
    alloc_counted = 1'b0;
    alloc_follower = 1'b0;
    merge = 1'b0;
    merge_index = s_own_index;
    lock_join = 1'b0;
    to_lock = 1'b0;
    release_entry = 1'b0;
    release_index = d_item.mshr;
    wb_push_slot = victim_slot;
    wb_push_sa = victim_tag.sa;
    wb_push_tenant = victim_tag.tenant;
    wb_push_deleted = victim_tag.deleted;
    release_set = '0;
    end_start = 1'b0;
    end_index = d_item.mshr;
    end_mark = s_follow_mask;
    end_again = 1'b0;
    grant_valid = 1'b0;
    grant_slot = hit_slot;
    grant_rec_valid = hit_tag.rec_valid;
    grant_from_fill = 1'b0;
    grant_blocked = s_blocked;
    step_more = 1'b0;
    old_load = 1'b0;
    looked_up = 1'b0;
    pend_add = 1'b0;
    pend_take = 1'b0;
    pend_clear = 1'b0;
    used_add = 1'b0;
    used_drop = 1'b0;
    used_drop_tenant = entry_tenant[d_item.mshr];
    occ_add = 1'b0;
    occ_add_tenant = d_item.tenant;
    occ_drop = 1'b0;
    occ_drop_tenant = victim_tag.tenant;
    miss = 1'b0;
    follow = 1'b0;
    splice = 1'b0;
    splice_drop = 1'b0;
    splice_reason = DROP_SA_INVALID;
    splice_mshr = d_item.mshr;
    evict = 1'b0;
    evict_slot = d_item.desc.slot;
    evict_tag = slot_tag;

    case (d_item.kind)
      STAGE_LOOKUP: begin
        need_out = 1'b1;
        if (d_item.retry) begin
          pend_take = 1'b1;
        end
        if (!d_item.retry && pending_nonempty) begin
          out_item.list = LIST_PENDING;
          pend_add = 1'b1;
        end else if (!item_apply) begin
          looked_up = 1'b1;
        end else if (s_mshr_hit && s_own_hit) begin
          looked_up = 1'b1;
          merge = 1'b1;
          out_item.list = LIST_MSHR;
          out_item.mshr = s_own_index;
          out_item.desc.slot = entry_slot[s_mshr_index];
          out_item.desc.version = slot_tag.version;
        end else if (mshr_open && (!s_mshr_ok || follow_short)) begin
          out_item.list = LIST_PENDING;
          pend_add = 1'b1;
        end else if (mshr_open) begin
          // Start a list of the item's own tenant and direction beside the leader's
          looked_up = 1'b1;
          follow = 1'b1;
          alloc = 1'b1;
          alloc_index = free_index;
          alloc_slot = entry_slot[s_mshr_index];
          alloc_follower = 1'b1;
          alloc_counted = 1'b1;
          used_add = 1'b1;
          out_item.list = LIST_MSHR;
          out_item.mshr = free_index;
          out_item.desc.slot = entry_slot[s_mshr_index];
          out_item.desc.version = slot_tag.version;
        end else if (hit && (hit_tag.deleted || !hit_tag.rec_valid)) begin
          looked_up = 1'b1;
          out_item.desc.action = ACTION_DROP;
          out_item.desc.drop_reason = DROP_SA_INVALID;
        end else if (hit && hit_tag.tenant != d_item.tenant) begin
          looked_up = 1'b1;
          out_item.desc.action = ACTION_DROP;
          out_item.desc.drop_reason = DROP_OWNERSHIP;
        end else if (hit) begin
          looked_up = 1'b1;
          touch = 1'b1;
          pin_add = 1'b1;
          tag_write = !hit_tag.dirty;
          tag_slot = hit_slot;
          tag_data = hit_tag;
          tag_data.dirty = 1'b1;
          out_item.desc.slot = hit_slot;
          out_item.desc.version = hit_tag.version;
        end else if (s_blocked) begin
          looked_up = 1'b1;
          out_item.desc.action = ACTION_DROP;
          out_item.desc.drop_reason = DROP_SA_INVALID;
        end else if (!s_mshr_ok || wb_short || mshr_short || overflow_short) begin
          out_item.list = LIST_PENDING;
          pend_add = 1'b1;
        end else begin
          looked_up = 1'b1;
          miss = 1'b1;
          alloc_counted = 1'b1;
          used_add = 1'b1;
          out_item.list = LIST_MSHR;
          out_item.mshr = victim_mshr;
          out_item.desc.slot = victim_slot;
          out_item.desc.version = 1'b0;
        end
      end

      // A lock for SA_UPDATE or STATS_READ of a blocked SA takes nothing and reads no record
      STAGE_LOCK: begin
        if (d_item.refuse_blocked && s_blocked) begin
          grant_valid = 1'b1;
        end else if (s_mshr_hit) begin
          lock_join = 1'b1;
        end else if (hit) begin
          alloc = 1'b1;
          alloc_index = free_index;
          alloc_slot = hit_slot;
          alloc_command = 1'b1;
          alloc_locked = 1'b1;
          tag_write = 1'b1;
          tag_slot = hit_slot;
          tag_data = hit_tag;
          tag_data.locked = 1'b1;
          grant_valid = 1'b1;
        end else begin
          miss = 1'b1;
          alloc_command = 1'b1;
        end
      end

      STAGE_FILL: begin
        // Packets that joined a command's fill of a blocked SA met its old record. The line
        // goes to the tenant its record names.
        splice = 1'b1;
        splice_drop = !fill_kept || s_blocked || fill_tenant != entry_tenant[d_item.mshr];
        splice_reason = fill_kept && !s_blocked ? DROP_OWNERSHIP : DROP_SA_INVALID;
        tag_write = 1'b1;
        tag_data = '0;
        tag_data.valid = 1'b1;
        tag_data.sa = d_item.sa;
        tag_data.tenant = fill_kept ? fill_tenant : d_item.tenant;
        tag_data.locked = entry_command[d_item.mshr] || leader_end;
        tag_data.dirty = (splice_count != '0 && !splice_drop) || fill_lease;
        tag_data.rec_valid = fill_kept;
        touch = !fill_gone;
        touch_slot = d_item.desc.slot;

        // Free the line of a failed or stale read, unless a command or followers hold it, and
        // move a kept line's occupancy to its owner
        if (fill_free) begin
          tag_data.valid = 1'b0;
          occ_drop = slot_is_line;
          occ_drop_tenant = d_item.tenant;
        end else if (fill_kept && fill_tenant != d_item.tenant) begin
          occ_drop = slot_is_line;
          occ_drop_tenant = d_item.tenant;
          occ_add = slot_is_line;
          occ_add_tenant = fill_tenant;
        end
        used_drop = entry_counted[d_item.mshr];
        if (entry_command[d_item.mshr]) begin
          to_lock = 1'b1;
          grant_valid = 1'b1;
          grant_slot = d_item.desc.slot;
          grant_rec_valid = fill_rec_valid;
          grant_from_fill = 1'b1;
        end else if (leader_end) begin
          end_start = 1'b1;
        end else begin
          release_entry = 1'b1;
        end

        // Dropped packets pin nothing, so free an overflow line at once
        if (!slot_is_line && splice_drop && !entry_command[d_item.mshr] && !fill_gone &&
            !leader_end) begin
          release_set = MSHRS'(1) << d_item.desc.slot[MSHR_W-1:0];
        end
      end

      STAGE_RELEASE, STAGE_EVICT: begin
        if (slot_tag.valid && (d_item.kind == STAGE_RELEASE || slot_tag.sa == d_item.sa)) begin
          if (slot_free) begin
            evict = 1'b1;
            occ_drop = slot_is_line;
            occ_drop_tenant = slot_tag.tenant;
            step_more = 1'b1;
          end
        end else begin
          step_more = 1'b1;
        end
      end

      STAGE_INSTALL: begin
        tag_write = 1'b1;
        tag_data.tenant = d_item.tenant;
        tag_data.dirty = 1'b1;
        tag_data.rec_valid = 1'b1;
        tag_data.deleted = 1'b0;
        if (slot_tag.tenant != d_item.tenant) begin
          occ_drop = slot_is_line;
          occ_drop_tenant = slot_tag.tenant;
          occ_add = slot_is_line;
        end
      end

      STAGE_UPDATE: begin
        tag_write = 1'b1;
        tag_data.dirty = 1'b1;
        tag_data.version = !slot_tag.version;
        old_load = 1'b1;
      end

      STAGE_DELETE: begin
        tag_write = 1'b1;
        tag_data.dirty = 1'b1;
        tag_data.deleted = 1'b1;
      end

      // A leader with followers ends here and keeps the lock, else the lock goes as it came
      STAGE_UNLOCK, STAGE_END: begin
        splice = 1'b1;
        splice_mshr = list_mshr;
        splice_drop = list_invalid || list_foreign;
        splice_reason = list_invalid ? DROP_SA_INVALID : DROP_OWNERSHIP;
        tag_write = 1'b1;
        tag_data.dirty = slot_tag.dirty || (splice_count != '0 && !splice_drop);
        end_index = splice_mshr;
        if (d_item.kind == STAGE_END && s_follow_any) begin
          splice = 1'b0;
          tag_write = 1'b0;
          end_again = 1'b1;
        end else if (d_item.kind == STAGE_UNLOCK && s_follow_any) begin
          end_start = 1'b1;
        end else begin
          tag_data.locked = 1'b0;
          release_entry = 1'b1;
          release_index = splice_mshr;

          // Ask for the release of an overflow line that this splice does not pin. The release
          // checks pins and locks again, so a request that comes early does no harm.
          if (!slot_is_line && (splice_count == '0 || splice_drop)) begin
            release_set = MSHRS'(1) << d_item.desc.slot[MSHR_W-1:0];
          end

          // A line left without a usable record is freed, so the next packet reads the SA
          // afresh. It holds no pins, since every packet that met it was dropped or parked.
          if (unlock_drop) begin
            tag_data.valid = 1'b0;
            occ_drop = slot_is_line;
            occ_drop_tenant = slot_tag.tenant;
            release_set = '0;
          end
        end
      end

      // Move a follower's list into its own queue, judged against the line
      STAGE_FOLLOW: begin
        splice = 1'b1;
        splice_drop = list_invalid || list_foreign;
        splice_reason = list_invalid ? DROP_SA_INVALID : DROP_OWNERSHIP;
        tag_write = 1'b1;
        tag_data.dirty = slot_tag.dirty || (splice_count != '0 && !splice_drop);
        used_drop = entry_counted[d_item.mshr];
        release_entry = 1'b1;
        if (!slot_is_line && (splice_count == '0 || splice_drop) && follow_last) begin
          release_set = MSHRS'(1) << d_item.desc.slot[MSHR_W-1:0];
        end
      end

      default: begin
        pend_clear = 1'b1;
        if (d_item.retry) begin
          evict = slot_free && slot_tag.tenant == d_item.tenant;
        end else if (flush_matches != '0) begin
          evict = 1'b1;
          evict_slot = {1'b0, d_item.set, flush_way};
          evict_tag = s_tags[flush_way];
          occ_drop = 1'b1;
          occ_drop_tenant = d_item.tenant;
          step_more = flush_matches > (CACHE_WAY_W + 1)'(1);
        end
      end
    endcase

    // Move a parked list into the tenant queue and pin the line once for each packet on it,
    // or mark the list dropped when the record cannot be used
    if (splice) begin
      need_out = splice_count != '0;
      out_item.is_list_op = 1'b1;
      out_item.drop = splice_drop;
      out_item.drop_reason = splice_reason;
      out_item.mshr = splice_mshr;
      out_item.tenant = entry_tenant[splice_mshr];
      out_item.dir = entry_dir[splice_mshr];
      pin_add = need_out && !splice_drop;
      pin_add_slot = d_item.desc.slot;
      pin_add_count = PIN_W'(splice_count);
    end

    // Write back a dirty line and invalidate it
    if (evict) begin
      need_wb = evict_tag.dirty;
      wb_push_slot = evict_slot;
      wb_push_sa = evict_tag.sa;
      wb_push_tenant = evict_tag.tenant;
      wb_push_deleted = evict_tag.deleted;
      tag_write = 1'b1;
      tag_slot = evict_slot;
      tag_data = evict_tag;
      tag_data.valid = 1'b0;
    end

    // Claim a line for a miss
    if (miss) begin
      alloc = 1'b1;
      alloc_index = victim_mshr;
      alloc_slot = victim_slot;
      tag_write = 1'b1;
      tag_slot = victim_slot;
      tag_data = '0;
      tag_data.valid = 1'b1;
      tag_data.filling = 1'b1;
      tag_data.sa = d_item.sa;
      tag_data.tenant = d_item.tenant;
      touch = victim_way_found;
      touch_slot = victim_slot;
      need_wb = victim_way_found && !victim_free_way && victim_tag.dirty;
      occ_add = victim_way_found && (victim_free_way || victim_tag.tenant != d_item.tenant);
      occ_drop = victim_way_found && !victim_free_way && victim_tag.tenant != d_item.tenant;
    end
  end

  // The read stage checked room for every push before it let the item in, so it never waits here
  assign d_done = d_valid;

  // The tag RAM writes whole rows, so hand it the set as this item sees it
  assign tag_row = s_tags;

  // Count overflow lines claimed by lookups against their tenant, and every overflow line freed
  assign overflow_add = miss && !victim_way_found && d_item.kind == STAGE_LOOKUP;
  assign overflow_drop = tag_write && tag_slot >= SLOT_W'(CACHE_LINES) && !tag_data.valid;
  assign overflow_drop_line = tag_slot[MSHR_W-1:0];

  assign d_heavy = d_item.kind != STAGE_LOOKUP || miss || follow;
  assign out_push = d_done && need_out;
  assign wb_push = d_done && need_wb;
  assign fill_done_ready = d_done && d_item.kind == STAGE_FILL;
  assign step_done = d_done && d_item.kind != STAGE_LOOKUP && d_item.kind != STAGE_FILL &&
      d_item.kind != STAGE_RELEASE && d_item.kind != STAGE_LOCK && d_item.kind != STAGE_FOLLOW &&
      d_item.kind != STAGE_END;
  // Packets parked on the lock were not pinned yet, and they keep the old version too. Only the
  // lists of the command's own tenant, in either direction, are kept and pin the line.
  assign old_load_count = slot_pins + (s_own_hit ? PIN_W'(entry_count[s_own_index]) : '0) +
      (s_other_dir_hit ? PIN_W'(entry_count[s_other_dir_index]) : '0) -
      PIN_W'(unpin_q && unpin_slot_q == d_item.desc.slot);


endmodule
