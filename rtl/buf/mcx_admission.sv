// Buffer admission and page accounting

module mcx_admission
  import mcx_pkg::*;
#(
    parameter int unsigned REQUESTERS   = 2,
    parameter int unsigned TENANT_COUNT = TENANTS,
    parameter int unsigned PAGE_TOTAL   = PAGES
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           mcx_alloc_if.allocator                    alloc         [  REQUESTERS],
           mcx_tenant_cfg_if.sink                    tenant_cfg,
    input  logic                  [PAGE_COUNT_W-1:0] reserve_out,
    input  logic                  [PAGE_COUNT_W-1:0] reserve_in,
    // Prefetched free pages
    input  logic                                     free_valid,
    input  page_t                                    free_page,
    output logic                                     free_pop,
    // Released chains
    input  logic                                     release_accept,
    input  tenant_t                                  release_tenant,
    input  dir_e                                     release_dir,
    input  logic                  [PAGE_COUNT_W-1:0] release_pages,
    // Charged pages per tenant and direction
    output logic                  [PAGE_COUNT_W-1:0] occupancy     [TENANT_COUNT][DIRS]
);

  localparam int unsigned WIDE_W = PAGE_COUNT_W + 2;
  localparam logic [WIDE_W-1:0] AllPages = WIDE_W'(PAGE_TOTAL);

  typedef enum logic [1:0] {
    SOURCE_MIN,
    SOURCE_POOL,
    SOURCE_RESERVE
  } source_e;

  logic [PAGE_COUNT_W-1:0] used_total[TENANT_COUNT];
  logic [PAGE_COUNT_W-1:0] used_dir[TENANT_COUNT][DIRS];
  logic [PAGE_COUNT_W-1:0] min_pages[TENANT_COUNT];
  logic [PAGE_COUNT_W-1:0] quota_pages[TENANT_COUNT];
  logic [WIDE_W-1:0] min_sum;
  logic [PAGE_COUNT_W-1:0] above_min;
  logic [PAGE_COUNT_W-1:0] reserve_used[DIRS];

  logic [REQUESTERS-1:0] requests;
  logic [REQUESTERS-1:0] chosen;
  tenant_t grant_tenant;
  dir_e grant_dir;
  logic [PAGE_COUNT_W-1:0] grant_used;
  logic [PAGE_COUNT_W-1:0] grant_min;
  logic [PAGE_COUNT_W-1:0] reserve_limit;
  logic within_quota;
  logic within_min;
  logic pool_room;
  logic reserve_room;
  logic allow;
  logic grant;
  logic deny;
  source_e source;
  logic [WIDE_W-1:0] pool_size;
  logic [WIDE_W-1:0] pool_used;
  logic release_same;
  logic cfg_on_grant;
  logic cfg_on_release;
  logic [WIDE_W-1:0] grant_term;
  logic [WIDE_W-1:0] release_term;
  logic [WIDE_W-1:0] cfg_term;
  logic [WIDE_W-1:0] release_return;
  tenant_t requests_tenant[REQUESTERS];
  dir_e requests_dir[REQUESTERS];

  // Pick one requester a cycle
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_req
    assign requests[r] = alloc[r].req;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mcx_arb_rr #(
      .N(REQUESTERS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(requests),
      .advance(1'b1),
      .grant(chosen),
      .grant_index()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    grant_tenant = '0;
    grant_dir = DIR_OUT;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (chosen[r]) begin
        grant_tenant = requests_tenant[r];
        grant_dir = requests_dir[r];
      end
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_fields
    assign requests_tenant[r] = alloc[r].tenant;
    assign requests_dir[r] = alloc[r].dir;
  end

  // Shared pool after minimums and both reserves
  always_comb begin
    logic [WIDE_W-1:0] claimed;
    logic [WIDE_W-1:0] reserved;

    claimed   = min_sum + WIDE_W'(reserve_out) + WIDE_W'(reserve_in);
    pool_size = claimed >= AllPages ? '0 : AllPages - claimed;
    reserved  = WIDE_W'(reserve_used[DIR_OUT]) + WIDE_W'(reserve_used[DIR_IN]);
    pool_used = WIDE_W'(above_min) > reserved ? WIDE_W'(above_min) - reserved : '0;
  end

  // Grant rule
  assign grant_used = used_total[grant_tenant];
  assign grant_min = min_pages[grant_tenant];
  assign reserve_limit = grant_dir == DIR_IN ? reserve_in : reserve_out;
  assign within_quota = grant_used < quota_pages[grant_tenant];
  assign within_min = grant_used < grant_min;
  assign pool_room = pool_used < pool_size;
  assign reserve_room = reserve_used[grant_dir] < reserve_limit;
  assign allow = within_quota && (within_min || pool_room || reserve_room);
  assign grant = |requests && allow && free_valid;
  assign deny = |requests && !allow;
  assign free_pop = grant;

  always_comb begin
    if (within_min) begin
      source = SOURCE_MIN;
    end else if (pool_room) begin
      source = SOURCE_POOL;
    end else begin
      source = SOURCE_RESERVE;
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_resp
    assign alloc[r].grant = grant && chosen[r];
    assign alloc[r].deny  = deny && chosen[r];
    assign alloc[r].page  = free_page;
  end

  // Charge and uncharge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANT_COUNT; t++) begin
        used_total[t] <= '0;
        for (int d = 0; d < DIRS; d++) begin
          used_dir[t][d] <= '0;
        end
      end
    end else begin
      for (int t = 0; t < TENANT_COUNT; t++) begin
        for (int d = 0; d < DIRS; d++) begin
          used_dir[t][d] <= used_dir[t][d]
              + PAGE_COUNT_W'(grant && grant_tenant == tenant_t'(t) && grant_dir == dir_e'(d))
              - (release_accept && release_tenant == tenant_t'(t) && release_dir == dir_e'(d)
                 ? release_pages : '0);
        end
        used_total[t] <= used_total[t] + PAGE_COUNT_W'(grant && grant_tenant == tenant_t'(t))
            - (release_accept && release_tenant == tenant_t'(t) ? release_pages : '0);
      end
    end
  end

  // Pages above minimums, exact for a grant, a release and a minimum change in one cycle
  function automatic logic [WIDE_W-1:0] above(input logic [PAGE_COUNT_W-1:0] used,
                                              input logic [PAGE_COUNT_W-1:0] minimum);
    return used > minimum ? WIDE_W'(used - minimum) : '0;
  endfunction

  always_comb begin
    logic [PAGE_COUNT_W-1:0] used_before;
    logic [PAGE_COUNT_W-1:0] used_after;
    logic [PAGE_COUNT_W-1:0] min_after;
    logic [PAGE_COUNT_W-1:0] cfg_min;

    cfg_min = tenant_cfg.cfg.buf_min_pages;
    used_after = '0;
    min_after = '0;
    release_same = grant && release_accept && release_tenant == grant_tenant;
    cfg_on_grant = tenant_cfg.valid && tenant_cfg.tenant == grant_tenant;
    cfg_on_release = tenant_cfg.valid && tenant_cfg.tenant == release_tenant;

    // Grant tenant
    grant_term = '0;
    if (grant) begin
      used_after = grant_used + 1'b1 - (release_same ? release_pages : '0);
      min_after  = cfg_on_grant ? cfg_min : grant_min;
      grant_term = above(used_after, min_after) - above(grant_used, grant_min);
    end

    // Release tenant when it is not the grant tenant
    release_term = '0;
    used_before = used_total[release_tenant];
    release_return = above(used_before, min_pages[release_tenant]) -
        above(used_before - release_pages, min_pages[release_tenant]);
    if (release_accept && !release_same) begin
      min_after = cfg_on_release ? cfg_min : min_pages[release_tenant];
      release_term = above(used_before - release_pages, min_after) -
          above(used_before, min_pages[release_tenant]);
    end

    // Configured tenant when neither of the above
    cfg_term = '0;
    if (tenant_cfg.valid && !(grant && cfg_on_grant) && !(release_accept && cfg_on_release)) begin
      cfg_term = above(used_total[tenant_cfg.tenant], cfg_min) -
          above(used_total[tenant_cfg.tenant], min_pages[tenant_cfg.tenant]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_min <= '0;
      for (int d = 0; d < DIRS; d++) begin
        reserve_used[d] <= '0;
      end
    end else begin
      above_min <= PAGE_COUNT_W'(WIDE_W'(above_min) + grant_term + release_term + cfg_term);

      // Released pages above the minimum repay the reserve first
      for (int d = 0; d < DIRS; d++) begin
        logic [PAGE_COUNT_W-1:0] lent;
        lent = reserve_used[d];
        if (release_accept && release_dir == dir_e'(d)) begin
          lent = WIDE_W'(lent) > release_return ? PAGE_COUNT_W'(WIDE_W'(lent) - release_return) : '0;
        end
        if (grant && source == SOURCE_RESERVE && grant_dir == dir_e'(d)) begin
          lent = lent + 1'b1;
        end
        reserve_used[d] <= lent;
      end
    end
  end

  // Tenant buffer configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_sum <= '0;
      for (int t = 0; t < TENANT_COUNT; t++) begin
        min_pages[t]   <= '0;
        quota_pages[t] <= '0;
      end
    end else if (tenant_cfg.valid) begin
      min_sum <= min_sum - WIDE_W'(min_pages[tenant_cfg.tenant])
          + WIDE_W'(tenant_cfg.cfg.buf_min_pages);
      min_pages[tenant_cfg.tenant] <= tenant_cfg.cfg.buf_min_pages;
      quota_pages[tenant_cfg.tenant] <= tenant_cfg.cfg.buf_quota_pages;
    end
  end

  assign occupancy = used_dir;

endmodule
