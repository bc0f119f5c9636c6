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
    output logic    overflow_ok,
    input  logic    retry_room,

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
    input  tenant_t occ_add_tenant,
    input  logic    occ_drop,
    input  tenant_t occ_drop_tenant,
    input  logic    overflow_add,
    input  mshr_t   overflow_add_line,
    input  logic    overflow_drop,
    input  mshr_t   overflow_drop_line,

    // Enqueues and list moves in decision order
    input  logic        out_push,
    output logic        out_ready,
    output logic        out_room,
    input  sched_item_t out_item,

    mcx_enq_if.source     enq,
    mcx_list_op_if.source list_op,

    output logic [TENANTS-1:0][DIRS-1:0][LOOKED_UP_W-1:0] looked_up_count
);

  localparam int unsigned SchedWidth = $bits(sched_item_t);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  logic [OCC_W-1:0] occupancy[TENANTS];
  logic [MSHR_W:0] mshr_used[TENANTS];
  logic [PEND_W-1:0] pending_count[TENANTS];
  logic [TENANTS-1:0] pending_nonzero;
  logic [PEND_W-1:0] pending_next;
  logic [TENANTS-1:0] retry_inflight;
  logic [MSHR_W:0] mshr_cap[TENANTS];
  logic [OCC_W-1:0] occupancy_cap[TENANTS];

  logic occ_add_q;
  logic occ_drop_q;
  logic used_add_q;
  logic used_drop_q;
  tenant_t add_tenant_q;
  tenant_t occ_add_tenant_q;
  tenant_t occ_drop_tenant_q;
  tenant_t used_drop_tenant_q;
  logic [OCC_W-1:0] occupancy_now;
  logic [MSHR_W:0] mshr_used_now;

  // Overflow lines claimed by misses, each counted against its tenant until it is freed
  logic [MSHRS-1:0] overflow_counted;
  tenant_t overflow_owner[MSHRS];
  logic [MSHR_W:0] overflow_held[TENANTS];
  logic overflow_add_q;
  mshr_t overflow_add_line_q;
  logic overflow_drop_q;
  mshr_t overflow_drop_line_q;
  tenant_t overflow_drop_tenant_q;
  logic [MSHR_W:0] overflow_held_now;

  logic out_valid;
  sched_item_t out_head;
  logic out_pop;
  logic retry_held;
  tenant_t retry_tenant;
  logic [TENANTS-1:0] retry_candidates;
  logic retry_found;
  logic [TENANT_W-1:0] retry_pick;
  logic retry_sent;
  logic retry_room_q;

  logic [OutCountWidth-1:0] out_count;

  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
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

  // Register the occupancy and MSHR updates of a decision, and apply them a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_add_q <= 1'b0;
      occ_drop_q <= 1'b0;
      used_add_q <= 1'b0;
      used_drop_q <= 1'b0;
      overflow_add_q <= 1'b0;
      overflow_drop_q <= 1'b0;
    end else begin
      occ_add_q <= d_done && occ_add;
      occ_drop_q <= d_done && occ_drop;
      used_add_q <= d_done && used_add;
      used_drop_q <= d_done && used_drop;
      overflow_add_q <= d_done && overflow_add;
      overflow_drop_q <= d_done && overflow_drop && overflow_counted[overflow_drop_line];
    end
    add_tenant_q <= d_tenant;
    occ_add_tenant_q <= occ_add_tenant;
    occ_drop_tenant_q <= occ_drop_tenant;
    used_drop_tenant_q <= used_drop_tenant;
    overflow_add_line_q <= overflow_add_line;
    overflow_drop_line_q <= overflow_drop_line;
    overflow_drop_tenant_q <= overflow_owner[overflow_drop_line];
  end

  // Caps of the tenant in the read stage, counting the update still on its way
  assign occupancy_now = occupancy[query_tenant] +
      OCC_W'(occ_add_q && occ_add_tenant_q == query_tenant) -
      OCC_W'(occ_drop_q && occ_drop_tenant_q == query_tenant);
  assign mshr_used_now = mshr_used[query_tenant] +
      (MSHR_W + 1)'(used_add_q && add_tenant_q == query_tenant) -
      (MSHR_W + 1)'(used_drop_q && used_drop_tenant_q == query_tenant);
  assign overflow_held_now = overflow_held[query_tenant] +
      (MSHR_W + 1)'(overflow_add_q && add_tenant_q == query_tenant) -
      (MSHR_W + 1)'(overflow_drop_q && overflow_drop_tenant_q == query_tenant);
  assign occupancy_ok = occupancy_now < occupancy_cap[query_tenant];
  assign mshr_ok = mshr_used_now < mshr_cap[query_tenant];

  // The MSHR cap also bounds the overflow lines a tenant holds, so a tenant at its occupancy cap
  // cannot take the overflow lines that other tenants' misses need
  assign overflow_ok = overflow_held_now < mshr_cap[query_tenant];
  assign pending_nonempty = pending_nonzero[d_tenant];

  // Keep a flag per tenant beside its pending count, so the decision reads one bit
  always_comb begin
    pending_next = pending_count[d_tenant] + PEND_W'(pend_add) - PEND_W'(pend_take);
    if (pend_clear) begin
      pending_next = '0;
    end
  end

  // Tenant counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        occupancy[t] <= '0;
        mshr_used[t] <= '0;
        pending_count[t] <= '0;
        looked_up_count[t] <= '0;
      end
      pending_nonzero <= '0;
      retry_inflight  <= '0;
    end else begin
      if (retry_sent) begin
        retry_inflight[retry_tenant] <= 1'b1;
      end
      if (d_done) begin
        if (looked_up) begin
          looked_up_count[d_tenant][d_dir] <= looked_up_count[d_tenant][d_dir] + 1'b1;
        end
        if (pend_add || pend_take || pend_clear) begin
          pending_count[d_tenant]   <= pending_next;
          pending_nonzero[d_tenant] <= pending_next != '0;
        end
        if (pend_take || pend_clear) begin
          retry_inflight[d_tenant] <= 1'b0;
        end
      end
      if (used_add_q) begin
        mshr_used[add_tenant_q] <= mshr_used[add_tenant_q] + 1'b1;
      end
      if (used_drop_q) begin
        mshr_used[used_drop_tenant_q] <= mshr_used[used_drop_tenant_q] - 1'b1;
      end
      if (occ_drop_q) begin
        occupancy[occ_drop_tenant_q] <= occupancy[occ_drop_tenant_q] - 1'b1;
      end
      if (occ_add_q) begin
        occupancy[occ_add_tenant_q] <= occupancy[occ_add_tenant_q] + 1'b1;
      end
    end
  end

  // Overflow lines held per tenant. A claim and a free never come from one decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        overflow_held[t] <= '0;
      end
      overflow_counted <= '0;
    end else begin
      if (overflow_drop_q) begin
        overflow_held[overflow_drop_tenant_q]  <= overflow_held[overflow_drop_tenant_q] - 1'b1;
        overflow_counted[overflow_drop_line_q] <= 1'b0;
      end
      if (overflow_add_q) begin
        overflow_held[add_tenant_q] <= overflow_held[add_tenant_q] + 1'b1;
        overflow_counted[overflow_add_line_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (overflow_add_q) begin
      overflow_owner[overflow_add_line_q] <= add_tenant_q;
    end
  end

  // Output toward the scheduler, with retries of pending lists in the gaps

  mcx_fifo #(
      .WIDTH(SchedWidth),
      .DEPTH(OutDepth)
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

  // Room for the item in the decision stage and one more
  assign out_room = out_count < OutCountWidth'(OutDepth - 1);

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
      retry_candidates[t] = pending_nonzero[t] && !retry_inflight[t] && retry_room_q &&
          mshr_used[t] < mshr_cap[t] && overflow_held[t] < mshr_cap[t] &&
          !(retry_held && retry_tenant == tenant_t'(t)) &&
          !((used_add_q || overflow_add_q) && add_tenant_q == tenant_t'(t));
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

  // Room for a retry, a cycle late, since the read stage checks it again before it takes one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_room_q <= 1'b0;
    end else begin
      retry_room_q <= retry_room;
    end
  end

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
