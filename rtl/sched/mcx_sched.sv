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
  logic arm_valid;
  slot_t arm_slot;
  tenant_t arm_tenant;
  logic [QUEUES-1:0] lease_mask;
  logic [TENANTS-1:0] tenant_held;

  // Enqueue from the cache, and list moves when no enqueue is offered. An answered hold list
  // goes first, so that no packet of its SA can pass it.
  assign enq.ready = !release_valid;
  assign append_valid = enq.valid && enq.ready;
  assign append_to_hold = enq.list == LIST_QUEUE && enq.desc.pkt.dir == DIR_OUT &&
      enq.desc.action == ACTION_APPLY && append_held;
  always_comb begin
    case (enq.list)
      LIST_MSHR: append_list = list_t'(MSHR_BASE) + list_t'(enq.mshr);
      LIST_PENDING: append_list = list_t'(PENDING_BASE) + list_t'(enq.desc.pkt.tenant);
      default: begin
        if (append_to_hold) begin
          append_list = list_t'(HOLD_BASE) + list_t'(append_hold);
        end else begin
          append_list = queue_list(enq.desc.pkt.tenant, enq.desc.pkt.dir);
        end
      end
    endcase
  end

  // Slot of each MSHR list, from the packets that park on it
  always_ff @(posedge clk) begin
    if (append_valid && enq.list == LIST_MSHR) begin
      mshr_slot[enq.mshr] <= enq.desc.slot;
    end
  end

  // An outbound fill whose lease write is open goes onto its hold list
  assign mshr_splice = list_op.valid && list_op.op == LIST_OP_SPLICE_MSHR && !enq.valid &&
      !release_valid;
  assign splice_slot = mshr_slot[list_op.mshr];
  assign splice_to_hold = list_op.dir == DIR_OUT && splice_held;
  assign splice_valid = mshr_splice || release_valid;
  assign retry_start = list_op.valid && list_op.op == LIST_OP_PENDING_RETRY;
  assign splice_mark.drop = list_op.drop;
  assign splice_mark.reason = list_op.drop_reason;
  always_comb begin
    if (release_valid) begin
      splice_source = list_t'(HOLD_BASE) + list_t'(release_hold);
      splice_target = queue_list(release_tenant, DIR_OUT);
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
      list_op.ready = !enq.valid && !release_valid;
    end else begin
      list_op.ready = retry_ready_start;
    end
  end

  mcx_sched_hold u_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .lease_fill_valid(seq.lease_fill_valid),
      .lease_fill_slot (seq.lease_fill_slot),
      .lease_done_valid(seq.lease_done_valid),
      .lease_done_slot (seq.lease_done_slot),
      .arm_valid       (arm_valid),
      .arm_slot        (arm_slot),
      .arm_tenant      (arm_tenant),
      .append_slot     (enq.desc.slot),
      .append_held     (append_held),
      .append_hold     (append_hold),
      .splice_slot     (splice_slot),
      .splice_held     (splice_held),
      .splice_hold     (splice_hold),
      .attach_valid    ((append_valid && append_to_hold) || (mshr_splice && splice_to_hold)),
      .attach_hold     (append_valid && append_to_hold ? append_hold : splice_hold),
      .attach_tenant   (append_valid && append_to_hold ? enq.desc.pkt.tenant : list_op.tenant),
      .held            (nonempty[HOLD_BASE+:LEASE_HOLDS]),
      .release_valid   (release_valid),
      .release_hold    (release_hold),
      .release_tenant  (release_tenant),
      .queue_mask      (lease_mask),
      .tenant_held     (tenant_held)
  );

  mcx_sched_lists u_lists (
      .clk             (clk),
      .rst_n           (rst_n),
      .append_valid    (append_valid),
      .append_list     (append_list),
      .append_desc     (enq.desc),
      .splice_valid    (splice_valid),
      .splice_source   (splice_source),
      .splice_keep_mark(release_valid),
      .splice_mark     (splice_mark),
      .splice_target   (splice_target),
      .candidate_list  (candidate_list),
      .pop_valid       (pop_valid),
      .pop_select      (pop_select),
      .pop_length      (pop_length),
      .read_desc       (read_desc),
      .nonempty        (nonempty)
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
      .queue_nonempty     (nonempty[QUEUES-1:0] & ~flush_mask & ~lease_mask),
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
      .park_valid   (append_valid && enq.list == LIST_MSHR),
      .park_mshr    (enq.mshr),
      .park_tenant  (enq.desc.pkt.tenant),
      .tenant_held  (tenant_held),
      .take_valid   (dispatch_pick),
      .take_tenant  (flush_grant ? flush_tenant : tenant_t'(pick_queue >> 1)),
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
      .arm_valid      (arm_valid),
      .arm_slot       (arm_slot),
      .arm_tenant     (arm_tenant),
      .ctx            (ctx),
      .seq            (seq),
      .life           (life),
      .tag            (tag),
      .lane           (lane)
  );

endmodule
