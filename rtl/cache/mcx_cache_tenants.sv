// Context cache tenant counters and scheduler output
module mcx_cache_tenants
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_tenant_cfg_if.sink tenant_cfg,

    // Caps of the tenant in the read stage
    input  tenant_t query_tenant,
    output logic    occupancy_ok,
    output logic    mshr_ok,

    // Updates from the decision stage
    input  logic    d_done,
    input  tenant_t d_tenant,
    input  dir_e    d_dir,
    output logic    pending_nonempty,
    input  logic    looked_up,
    input  logic    pend_add,
    input  logic    pend_take,
    input  logic    pend_clear,
    input  logic    used_add,
    input  logic    used_drop,
    input  tenant_t used_drop_tenant,
    input  logic    occ_add,
    input  logic    occ_drop,
    input  tenant_t occ_drop_tenant,

    // Enqueues and list moves in decision order
    input  logic        out_push,
    output logic        out_ready,
    input  sched_item_t out_item,

    mcx_enq_if.source     enq,
    mcx_list_op_if.source list_op,

    output logic [TENANTS-1:0][DIRS-1:0][LOOKED_UP_W-1:0] looked_up_count
);

  localparam int unsigned SchedWidth = $bits(sched_item_t);

  logic [OCC_W-1:0] occupancy[TENANTS];
  logic [MSHR_W:0] mshr_used[TENANTS];
  logic [PEND_W-1:0] pending_count[TENANTS];
  logic [TENANTS-1:0] retry_inflight;
  logic [MSHR_W:0] mshr_cap[TENANTS];
  logic [OCC_W-1:0] occupancy_cap[TENANTS];

  logic out_valid;
  sched_item_t out_head;
  logic out_pop;
  logic retry_held;
  tenant_t retry_tenant;
  logic [TENANTS-1:0] retry_candidates;
  logic retry_found;
  logic [TENANT_W-1:0] retry_pick;
  logic retry_sent;

  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic [2:0] out_count;
  logic [TENANTS-1:0] retry_grant;
  // verilator lint_on UNUSEDSIGNAL

  // Tenant settings

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        mshr_cap[t] <= '0;
        occupancy_cap[t] <= '0;
      end
    end else if (tenant_cfg.valid) begin
      mshr_cap[tenant_cfg.tenant] <= tenant_cfg.cfg.mshr_cap;
      occupancy_cap[tenant_cfg.tenant] <= tenant_cfg.cfg.occupancy_cap;
    end
  end

  // Caps and pending list of the tenants in the pipeline
  assign occupancy_ok = occupancy[query_tenant] < occupancy_cap[query_tenant];
  assign mshr_ok = mshr_used[query_tenant] < mshr_cap[query_tenant];
  assign pending_nonempty = pending_count[d_tenant] != '0;

  // Tenant counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        occupancy[t] <= '0;
        mshr_used[t] <= '0;
        pending_count[t] <= '0;
        looked_up_count[t] <= '0;
      end
      retry_inflight <= '0;
    end else begin
      if (retry_sent) begin
        retry_inflight[retry_tenant] <= 1'b1;
      end
      if (d_done) begin
        if (looked_up) begin
          looked_up_count[d_tenant][d_dir] <= looked_up_count[d_tenant][d_dir] + 1'b1;
        end
        if (pend_add || pend_take) begin
          pending_count[d_tenant] <= pending_count[d_tenant] + PEND_W'(pend_add) -
              PEND_W'(pend_take);
        end
        if (pend_take) begin
          retry_inflight[d_tenant] <= 1'b0;
        end
        if (pend_clear) begin
          pending_count[d_tenant]  <= '0;
          retry_inflight[d_tenant] <= 1'b0;
        end
        if (used_add) begin
          mshr_used[d_tenant] <= mshr_used[d_tenant] + 1'b1;
        end
        if (used_drop) begin
          mshr_used[used_drop_tenant] <= mshr_used[used_drop_tenant] - 1'b1;
        end
        if (occ_drop) begin
          occupancy[occ_drop_tenant] <= occupancy[occ_drop_tenant] - 1'b1;
        end
        if (occ_add) begin
          occupancy[d_tenant] <= occupancy[d_tenant] + 1'b1;
        end
      end
    end
  end

  // Output toward the scheduler, with retries of pending lists in the gaps

  mcx_fifo #(
      .WIDTH(SchedWidth),
      .DEPTH(4)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(out_ready),
      .in_data(out_item),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data(out_head),
      .count(out_count)
  );

  assign enq.valid = rst_n && out_valid && !out_head.is_list_op;
  assign enq.list = out_head.list;
  assign enq.mshr = out_head.mshr;
  assign enq.desc = out_head.desc;

  assign list_op.valid = rst_n && ((out_valid && out_head.is_list_op) || (!out_valid && retry_held));
  assign list_op.op = out_valid ? LIST_OP_SPLICE_MSHR : LIST_OP_PENDING_RETRY;
  assign list_op.mshr = out_head.mshr;
  assign list_op.tenant = out_valid ? out_head.tenant : retry_tenant;
  assign list_op.dir = out_valid ? out_head.dir : DIR_OUT;
  assign list_op.drop = out_valid && out_head.drop;
  assign list_op.drop_reason = out_head.drop_reason;

  assign out_pop = out_valid && (out_head.is_list_op ? list_op.ready : enq.ready);
  assign retry_sent = !out_valid && retry_held && list_op.ready;

  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      retry_candidates[t] = pending_count[t] != '0 && !retry_inflight[t] &&
          mshr_used[t] < mshr_cap[t] && !(retry_held && retry_tenant == tenant_t'(t));
    end
  end

  mcx_arb_rr #(
      .N(TENANTS)
  ) u_retry_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(retry_candidates),
      .advance(!retry_held && retry_found),
      .grant(retry_grant),
      .grant_index(retry_pick)
  );
  assign retry_found = |retry_candidates;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_held   <= 1'b0;
      retry_tenant <= '0;
    end else if (!retry_held) begin
      retry_held   <= retry_found;
      retry_tenant <= retry_pick;
    end else if (retry_sent) begin
      retry_held <= 1'b0;
    end
  end

endmodule
