// Tenant flush in the scheduler
module mcx_sched_flush
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request from the command manager, held for the whole flush
    input  logic    flush_valid,
    input  tenant_t flush_tenant,
    output logic    flush_drained,

    // List state and the MSHR lists as they are filled
    input logic    [  LISTS-1:0] nonempty,
    input logic                  park_valid,
    input mshr_t                 park_mshr,
    input tenant_t               park_tenant,
    input logic    [TENANTS-1:0] tenant_held,

    // Pops for dispatch, and commits
    input logic    take_valid,
    input tenant_t take_tenant,
    // Parked packets, taken again when they are picked again
    input logic    untake_valid,
    input tenant_t untake_tenant,
    input logic    commit_valid,
    input tenant_t commit_tenant,

    // Flush pops
    output logic               want,
    output list_t              list,
    output logic               from_pending,
    output logic  [QUEUES-1:0] queue_mask
);

  typedef logic [OUTSTANDING_W-1:0] count_t;

  logic active;
  tenant_t tenant;
  count_t outstanding[TENANTS];
  tenant_t mshr_owner[MSHRS];
  list_t out_list;
  list_t in_list;
  list_t pending_list;
  logic parked;
  logic lists_empty;

  // Latch the request, so every decision below works from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      tenant <= '0;
    end else begin
      active <= flush_valid;
      if (flush_valid) begin
        tenant <= flush_tenant;
      end
    end
  end

  // Owner of each MSHR list, from the packet that parked on it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        mshr_owner[m] <= '0;
      end
    end else if (park_valid) begin
      mshr_owner[park_mshr] <= park_tenant;
    end
  end

  // Packets popped for dispatch and not yet committed, per tenant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        outstanding[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        outstanding[t] <= outstanding[t] +
            count_t'(take_valid && take_tenant == tenant_t'(t)) -
            count_t'(commit_valid && commit_tenant == tenant_t'(t)) -
            count_t'(untake_valid && untake_tenant == tenant_t'(t));
      end
    end
  end

  // Queues first, then the pending list
  assign out_list = queue_list(tenant, DIR_OUT);
  assign in_list = queue_list(tenant, DIR_IN);
  assign pending_list = list_t'(PENDING_BASE) + list_t'(tenant);

  always_comb begin
    want = active;
    from_pending = 1'b0;
    list = out_list;
    if (nonempty[out_list]) begin
      list = out_list;
    end else if (nonempty[in_list]) begin
      list = in_list;
    end else if (nonempty[pending_list]) begin
      list = pending_list;
      from_pending = 1'b1;
    end else begin
      want = 1'b0;
    end
  end

  // Hide the tenant's queues from DRR, so none of its packets is sent while the flush runs
  always_comb begin
    queue_mask = '0;
    queue_mask[queue_t'(out_list)] = active;
    queue_mask[queue_t'(in_list)] = active;
  end

  // Parked and held packets are dropped once their fill or lease splices them into a queue
  always_comb begin
    parked = tenant_held[tenant];
    for (int m = 0; m < MSHRS; m++) begin
      if (nonempty[MSHR_BASE+m] && mshr_owner[m] == tenant) begin
        parked = 1'b1;
      end
    end
  end

  assign lists_empty = !nonempty[out_list] && !nonempty[in_list] && !nonempty[pending_list] &&
      !parked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_drained <= 1'b0;
    end else begin
      flush_drained <= flush_valid && active && flush_tenant == tenant && lists_empty &&
          outstanding[tenant] == '0;
    end
  end

endmodule
