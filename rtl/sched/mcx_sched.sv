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
    input pkt_len_t return_length
);

  logic append_valid;
  list_t append_list;
  logic splice_valid;
  logic retry_start;
  list_t [CANDIDATES-1:0] candidate_list;
  page_t [CANDIDATES-1:0] candidate_head;
  page_t [CANDIDATES-1:0] candidate_tail;
  logic pop_valid;
  logic [CAND_W-1:0] pop_select;
  pkt_len_t pop_length;
  pkt_desc_t read_desc;
  logic [LISTS-1:0] nonempty;
  logic pick_valid;
  logic pick_ready;
  dir_e pick_dir;
  // verilator lint_off UNUSEDSIGNAL
  queue_t pick_queue;
  // verilator lint_on UNUSEDSIGNAL
  logic retry_want;
  logic retry_grant;
  logic retry_turn;
  logic drr_allow;
  logic retry_ready_start;

  // Enqueue from the cache, and list moves when no enqueue is offered
  assign enq.ready = 1'b1;
  assign append_valid = enq.valid;
  always_comb begin
    case (enq.list)
      LIST_MSHR: append_list = list_t'(MSHR_BASE) + list_t'(enq.mshr);
      LIST_PENDING: append_list = list_t'(PENDING_BASE) + list_t'(enq.desc.pkt.tenant);
      default: append_list = queue_list(enq.desc.pkt.tenant, enq.desc.pkt.dir);
    endcase
  end

  assign splice_valid = list_op.valid && list_op.op == LIST_OP_SPLICE_MSHR && !enq.valid;
  assign retry_start  = list_op.valid && list_op.op == LIST_OP_PENDING_RETRY;
  always_comb begin
    if (list_op.op == LIST_OP_SPLICE_MSHR) begin
      list_op.ready = !enq.valid;
    end else begin
      list_op.ready = retry_ready_start;
    end
  end

  mcx_sched_lists u_lists (
      .clk           (clk),
      .rst_n         (rst_n),
      .append_valid  (append_valid),
      .append_list   (append_list),
      .append_desc   (enq.desc),
      .splice_valid  (splice_valid),
      .splice_mshr   (list_op.mshr),
      .splice_queue  (queue_t'(queue_list(list_op.tenant, list_op.dir))),
      .candidate_list(candidate_list),
      .candidate_head(candidate_head),
      .candidate_tail(candidate_tail),
      .pop_valid     (pop_valid),
      .pop_select    (pop_select),
      .pop_length    (pop_length),
      .read_desc     (read_desc),
      .nonempty      (nonempty)
  );

  // Retry and dispatch share the read ports, taking turns when both want them
  assign drr_allow   = pick_ready && !(retry_want && retry_turn);
  assign retry_grant = retry_want && !pick_valid;
  assign pop_valid   = pick_valid || retry_grant;
  assign pop_select  = pick_valid ? CAND_W'(pick_dir) : CAND_W'(RETRY_CANDIDATE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_turn <= 1'b0;
    end else begin
      retry_turn <= retry_want && !retry_grant;
    end
  end

  mcx_drr u_drr (
      .clk               (clk),
      .rst_n             (rst_n),
      .quantum           (drr_quantum),
      .inflight_limit_out(inflight_out),
      .inflight_limit_in (inflight_in),
      .tenant_cfg        (tenant_cfg),
      .queue_nonempty    (nonempty[QUEUES-1:0]),
      .allow             (drr_allow),
      .pick_valid        (pick_valid),
      .pick_dir          (pick_dir),
      .pick_queue        (pick_queue),
      .current_list      (candidate_list[DIRS-1:0]),
      .pick_length       (pop_length),
      .return_valid      (return_valid),
      .return_dir        (return_dir),
      .return_length     (return_length)
  );

  mcx_sched_retry u_retry (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (retry_start),
      .start_ready     (retry_ready_start),
      .start_tenant    (list_op.tenant),
      .pending_list    (candidate_list[RETRY_CANDIDATE]),
      .pending_nonempty(nonempty[candidate_list[RETRY_CANDIDATE]]),
      .pending_head    (candidate_head[RETRY_CANDIDATE]),
      .pending_tail    (candidate_tail[RETRY_CANDIDATE]),
      .want            (retry_want),
      .granted         (retry_grant),
      .read_desc       (read_desc),
      .retry           (retry)
  );

  mcx_dispatch u_dispatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .pick_valid(pick_valid),
      .pick_ready(pick_ready),
      .read_desc (read_desc),
      .ctx       (ctx),
      .seq       (seq),
      .life      (life),
      .tag       (tag),
      .lane      (lane)
  );

endmodule
