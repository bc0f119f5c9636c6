// Scheduler and dispatch
module mcx_sched
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] drr_quantum,
    input logic [23:0] inflight_out,
    input logic [23:0] inflight_in,

    mcx_tenant_cfg_if.sink tenant_cfg,
    mcx_enq_if.sink        enq,
    mcx_list_op_if.sink    list_op,
    mcx_desc_if.source     retry,

    mcx_ctx_rd_if.client       ctx,
    mcx_seq_dispatch_if.client seq,
    mcx_life_if.client         life,
    mcx_tag_if.source          tag,
    mcx_lane_job_if.source     lane[LANES],

    input logic     return_valid,
    input dir_e     return_dir,
    input pkt_len_t return_length,

    // Tenant flush from the command manager
    input  logic    flush_valid,
    input  tenant_t flush_tenant,
    output logic    flush_drained,
    output logic    flush_unlooked_valid,
    output tenant_t flush_unlooked_tenant,
    output dir_e    flush_unlooked_dir,

    // Commits, one per tag
    input logic    commit_valid,
    input tenant_t commit_tenant,

    // One pulse per descriptor read
    output logic desc_read
);

  logic append_valid;
  list_t append_list;
  logic splice_valid;
  logic mshr_splice;
  list_t splice_source;
  list_t splice_target;
  mark_t splice_mark;
  logic retry_start;
  list_t [CANDIDATES-1:0] candidate_list;
  logic pop_valid;
  logic [CAND_W-1:0] pop_select;
  pkt_len_t pop_length;
  pkt_desc_t read_desc;
  logic [LISTS-1:0] nonempty;
  logic pick_valid;
  logic pick_ready;
  dir_e pick_dir;
  queue_t pick_queue;
  logic retry_want;
  logic retry_grant;
  logic retry_turn;
  logic drr_allow;
  logic retry_ready_start;
  logic flush_want;
  logic flush_grant;
  logic flush_from_pending;
  logic [QUEUES-1:0] flush_mask;
  logic dispatch_pick;
  logic flushed_valid;
  logic flushed_pending;
  dir_e flushed_dir;
  pkt_len_t flushed_length;
  logic growth_valid;
  queue_t growth_queue;
  logic [GROWTH_W-1:0] growth_bytes;

  // Lease holds
  slot_t mshr_slot[MSHRS];
  logic append_held;
  hold_t append_hold;
  logic append_to_hold;
  slot_t splice_slot;
  logic splice_held;
  hold_t splice_hold;
  logic splice_to_hold;
  logic release_valid;
  hold_t release_hold;
  tenant_t release_tenant;
  logic fill_release;
  logic [TENANTS-1:0] fill_held;
  logic [TENANTS-1:0] tenant_held;

  // Lease-end holds
  page_t pop_page;
  page_t last_pick;
  logic pipeline_busy;
  logic park_room;
  logic park_held;
  logic park_parking;
  logic decided_valid;
  logic decided_open;
  logic decided_park;
  logic decided_pending;
  page_t decided_page;
  pkt_len_t decided_length;
  slot_t decided_slot;
  tenant_t decided_tenant;
  logic [QUEUES-1:0] queue_nonempty;
  list_t mark_list;
  page_t mark_tail;
  logic mark_append;
  logic mark_valid;
  page_t mark_page;
  logic append_parked;
  list_t append_park_list;
  logic append_to_park;
  logic parked_valid;
  page_t parked_page;
  pkt_len_t parked_length;
  slot_t parked_slot;
  tenant_t parked_tenant;
  list_t parked_list;
  logic park_release;
  logic park_release_go;
  list_t park_release_source;
  list_t park_release_target;
  logic [TENANTS-1:0] park_held_tenants;

  // A packet parked at its lease end takes the append port first, in the cycle after its
  // decision. Enqueues from the cache come next, and list moves only when no enqueue is offered.
  // An answered hold list goes ahead of enqueues, so that no packet of its SA can pass it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_valid <= 1'b0;
    end else begin
      parked_valid <= decided_valid && decided_park;
    end
  end

  always_ff @(posedge clk) begin
    parked_page   <= decided_page;
    parked_length <= decided_length;
    parked_slot   <= decided_slot;
    parked_tenant <= decided_tenant;
  end

  assign fill_release = release_valid && !parked_valid;
  assign park_release_go = park_release && !parked_valid && !release_valid;
  assign enq.ready = !release_valid && !park_release && !parked_valid;
  assign append_valid = (enq.valid && enq.ready) || parked_valid;
  assign append_to_hold = enq.list == LIST_QUEUE && enq.desc.pkt.dir == DIR_OUT &&
      enq.desc.action == ACTION_APPLY && append_held;
  assign append_to_park = enq.list == LIST_QUEUE && enq.desc.pkt.dir == DIR_OUT &&
      enq.desc.action == ACTION_APPLY && append_parked && !append_held;
  always_comb begin
    if (parked_valid) begin
      append_list = parked_list;
    end else begin
      case (enq.list)
        LIST_MSHR: append_list = list_t'(MSHR_BASE) + list_t'(enq.mshr);
        LIST_PENDING: append_list = list_t'(PENDING_BASE) + list_t'(enq.desc.pkt.tenant);
        default: begin
          if (append_to_hold) begin
            append_list = list_t'(HOLD_BASE) + list_t'(append_hold);
          end else if (append_to_park) begin
            append_list = append_park_list;
          end else begin
            append_list = queue_list(enq.desc.pkt.tenant, enq.desc.pkt.dir);
          end
        end
      endcase
    end
  end

  // Slot of each MSHR list, from the packets that park on it
  always_ff @(posedge clk) begin
    if (enq.valid && enq.ready && enq.list == LIST_MSHR) begin
      mshr_slot[enq.mshr] <= enq.desc.slot;
    end
  end

  // An outbound fill whose lease write is open goes onto its hold list. The slot of an empty
  // MSHR list is stale, so such a splice, which moves nothing, never names a hold. A dropped list
  // waits for no lease, and a hold releases into one tenant's queue, so it goes straight there.
  assign mshr_splice = list_op.valid && list_op.op == LIST_OP_SPLICE_MSHR && !enq.valid &&
      !release_valid && !park_release && !parked_valid;
  assign splice_slot = mshr_slot[list_op.mshr];
  assign splice_to_hold = list_op.dir == DIR_OUT && !list_op.drop && splice_held &&
      nonempty[list_t'(MSHR_BASE)+list_t'(list_op.mshr)];
  assign splice_valid = mshr_splice || fill_release || park_release_go;
  assign retry_start = list_op.valid && list_op.op == LIST_OP_PENDING_RETRY;
  assign splice_mark.drop = list_op.drop;
  assign splice_mark.reason = list_op.drop_reason;
  always_comb begin
    if (release_valid) begin
      splice_source = list_t'(HOLD_BASE) + list_t'(release_hold);
      splice_target = queue_list(release_tenant, DIR_OUT);
    end else if (park_release) begin
      splice_source = park_release_source;
      splice_target = park_release_target;
    end else if (splice_to_hold) begin
      splice_source = list_t'(MSHR_BASE) + list_t'(list_op.mshr);
      splice_target = list_t'(HOLD_BASE) + list_t'(splice_hold);
    end else begin
      splice_source = list_t'(MSHR_BASE) + list_t'(list_op.mshr);
      splice_target = queue_list(list_op.tenant, list_op.dir);
    end
  end

  always_comb begin
    if (list_op.op == LIST_OP_SPLICE_MSHR) begin
      list_op.ready = !enq.valid && !release_valid && !park_release && !parked_valid;
    end else begin
      list_op.ready = retry_ready_start;
    end
  end

  mcx_sched_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .lease_fill_valid(seq.lease_fill_valid),
      .lease_fill_slot(seq.lease_fill_slot),
      .lease_done_valid(seq.lease_done_valid),
      .lease_done_slot(seq.lease_done_slot),
      .append_slot(enq.desc.slot),
      .append_held(append_held),
      .append_hold(append_hold),
      .splice_slot(splice_slot),
      .splice_held(splice_held),
      .splice_hold(splice_hold),
      .attach_valid((enq.valid && enq.ready && append_to_hold) || (mshr_splice && splice_to_hold)),
      .attach_hold(enq.valid && enq.ready && append_to_hold ? append_hold : splice_hold),
      .attach_tenant   (enq.valid && enq.ready && append_to_hold ? enq.desc.pkt.tenant : list_op.tenant),
      .held(nonempty[HOLD_BASE+:LEASE_HOLDS]),
      .release_valid(release_valid),
      .release_hold(release_hold),
      .release_tenant(release_tenant),
      .tenant_held(fill_held)
  );

  // Mark a new lease-end hold with the packet appended to the tenant's outbound queue in this
  // cycle, else with the queue's tail, else with the last packet picked while any is still before
  // the decision stage
  assign queue_nonempty = nonempty[QUEUES-1:0];
  assign mark_list = queue_list(decided_tenant, DIR_OUT);
  assign mark_append = enq.valid && enq.ready && append_list == mark_list;
  assign mark_valid = mark_append || queue_nonempty[queue_t'(mark_list)] || dispatch_pick ||
      pipeline_busy;
  always_comb begin
    if (mark_append) begin
      mark_page = enq.desc.pkt.head;
    end else if (queue_nonempty[queue_t'(mark_list)]) begin
      mark_page = mark_tail;
    end else if (dispatch_pick) begin
      mark_page = pop_page;
    end else begin
      mark_page = last_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick <= '0;
    end else if (dispatch_pick) begin
      last_pick <= pop_page;
    end
  end

  mcx_sched_park u_park (
      .clk             (clk),
      .rst_n           (rst_n),
      .decided_valid   (decided_valid),
      .decided_page    (decided_page),
      .decided_slot    (decided_slot),
      .decided_tenant  (decided_tenant),
      .decided_open    (decided_open),
      .decided_park    (decided_park),
      .decided_pending (decided_pending),
      .mark_valid      (mark_valid),
      .mark_page       (mark_page),
      .lease_done_valid(seq.lease_done_valid),
      .lease_done_slot (seq.lease_done_slot),
      .decide_slot     (decided_slot),
      .decide_held     (park_held),
      .decide_parking  (park_parking),
      .room            (park_room),
      .append_slot     (enq.desc.slot),
      .append_held     (append_parked),
      .append_list     (append_park_list),
      .parked_valid    (parked_valid),
      .parked_slot     (parked_slot),
      .parked_list     (parked_list),
      .held            (nonempty[PARK_BASE+:2*PARK_HOLDS]),
      .release_valid   (park_release),
      .release_source  (park_release_source),
      .release_target  (park_release_target),
      .release_taken   (park_release_go),
      .tenant_held     (park_held_tenants)
  );

  assign tenant_held = fill_held | park_held_tenants;

  mcx_sched_lists u_lists (
      .clk             (clk),
      .rst_n           (rst_n),
      .append_valid    (append_valid),
      .append_list     (append_list),
      .append_desc     (enq.desc),
      .append_link_only(parked_valid),
      .append_page     (parked_page),
      .append_length   (parked_length),
      .splice_valid    (splice_valid),
      .splice_source   (splice_source),
      .splice_keep_mark(release_valid || park_release),
      .splice_mark     (splice_mark),
      .splice_target   (splice_target),
      .candidate_list  (candidate_list),
      .pop_valid       (pop_valid),
      .pop_select      (pop_select),
      .pop_length      (pop_length),
      .pop_page        (pop_page),
      .read_desc       (read_desc),
      .nonempty        (nonempty),
      .peek_list       (mark_list),
      .peek_tail       (mark_tail)
  );

  // Retry and dispatch share the read ports, taking turns when both want them. A flush goes
  // before DRR, because a busy engine would otherwise hold it off for as long as it stays busy.
  assign flush_grant = flush_want && pick_ready && !(retry_want && retry_turn);
  assign drr_allow = pick_ready && !(retry_want && retry_turn) && !flush_want;
  assign retry_grant = retry_want && !pick_valid && !flush_grant;
  assign pop_valid = pick_valid || retry_grant || flush_grant;
  assign dispatch_pick = pick_valid || flush_grant;
  assign desc_read = pop_valid;

  always_comb begin
    if (flush_grant) begin
      pop_select = CAND_W'(FLUSH_CANDIDATE);
    end else if (pick_valid) begin
      pop_select = CAND_W'(pick_dir);
    end else begin
      pop_select = CAND_W'(RETRY_CANDIDATE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_turn <= 1'b0;
    end else begin
      retry_turn <= retry_want && !retry_grant;
    end
  end

  mcx_drr u_drr (
      .clk                (clk),
      .rst_n              (rst_n),
      .quantum            (drr_quantum),
      .inflight_limit_out (inflight_out),
      .inflight_limit_in  (inflight_in),
      .tenant_cfg         (tenant_cfg),
      .queue_nonempty     (nonempty[QUEUES-1:0] & ~flush_mask),
      .allow              (drr_allow),
      .pick_valid         (pick_valid),
      .pick_dir           (pick_dir),
      .pick_queue         (pick_queue),
      .current_list       (candidate_list[DIRS-1:0]),
      .pick_length        (pop_length),
      .return_valid       (return_valid),
      .return_dir         (return_dir),
      .return_length      (return_length),
      .flush_charge_valid (flushed_valid),
      .flush_charge_dir   (flushed_dir),
      .flush_charge_length(flushed_length),
      .park_refund_valid  (parked_valid),
      .park_refund_length (parked_length),
      .growth_valid       (growth_valid),
      .growth_queue       (growth_queue),
      .growth_bytes       (growth_bytes)
  );

  mcx_sched_retry u_retry (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (retry_start),
      .start_ready     (retry_ready_start),
      .start_tenant    (list_op.tenant),
      .pending_list    (candidate_list[RETRY_CANDIDATE]),
      .pending_nonempty(nonempty[candidate_list[RETRY_CANDIDATE]]),
      .want            (retry_want),
      .granted         (retry_grant),
      .read_desc       (read_desc),
      .retry           (retry)
  );

  mcx_sched_flush u_flush (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_valid  (flush_valid),
      .flush_tenant (flush_tenant),
      .flush_drained(flush_drained),
      .nonempty     (nonempty),
      .park_valid   (enq.valid && enq.ready && enq.list == LIST_MSHR),
      .park_mshr    (enq.mshr),
      .park_tenant  (enq.desc.pkt.tenant),
      .tenant_held  (tenant_held),
      .take_valid   (dispatch_pick),
      .take_tenant  (flush_grant ? flush_tenant : tenant_t'(pick_queue >> 1)),
      .untake_valid (parked_valid),
      .untake_tenant(parked_tenant),
      .commit_valid (commit_valid),
      .commit_tenant(commit_tenant),
      .want         (flush_want),
      .list         (candidate_list[FLUSH_CANDIDATE]),
      .from_pending (flush_from_pending),
      .queue_mask   (flush_mask)
  );

  assign flush_unlooked_valid = flushed_valid && flushed_pending;
  assign flush_unlooked_tenant = tag.tenant;
  assign flush_unlooked_dir = flushed_dir;

  mcx_dispatch u_dispatch (
      .clk            (clk),
      .rst_n          (rst_n),
      .pick_valid     (dispatch_pick),
      .pick_flush     (flush_grant),
      .pick_pending   (flush_from_pending),
      .pick_ready     (pick_ready),
      .read_desc      (read_desc),
      .flushed_valid  (flushed_valid),
      .flushed_pending(flushed_pending),
      .flushed_dir    (flushed_dir),
      .flushed_length (flushed_length),
      .growth_valid   (growth_valid),
      .growth_queue   (growth_queue),
      .growth_bytes   (growth_bytes),
      .park_room      (park_room),
      .park_held      (park_held),
      .park_parking   (park_parking),
      .decided_valid  (decided_valid),
      .decided_open   (decided_open),
      .decided_park   (decided_park),
      .decided_pending(decided_pending),
      .decided_page   (decided_page),
      .decided_length (decided_length),
      .decided_slot   (decided_slot),
      .decided_tenant (decided_tenant),
      .pipeline_busy  (pipeline_busy),
      .ctx            (ctx),
      .seq            (seq),
      .life           (life),
      .tag            (tag),
      .lane           (lane)
  );

endmodule
