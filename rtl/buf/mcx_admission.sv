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
  logic [PAGE_COUNT_W-1:0] min_part[TENANT_COUNT][DIRS];
  logic [TENANT_COUNT-1:0] min_split;
  logic [PAGE_COUNT_W-1:0] quota_pages[TENANT_COUNT];
  logic [WIDE_W-1:0] min_sum;
  logic [PAGE_COUNT_W-1:0] above_min;
  logic [WIDE_W-1:0] above_now;
  logic [PAGE_COUNT_W-1:0] reserve_used[DIRS];

  logic [REQUESTERS-1:0] requests;
  logic [REQUESTERS-1:0] chosen;
  tenant_t grant_tenant;
  dir_e grant_dir;
  logic [PAGE_COUNT_W-1:0] grant_used;
  logic grant_split;
  logic [PAGE_COUNT_W-1:0] grant_level;
  logic [PAGE_COUNT_W-1:0] grant_floor;
  logic [WIDE_W-1:0] grant_claim;
  logic [PAGE_COUNT_W-1:0] reserve_limit;
  logic within_quota;
  logic within_min;
  logic within_claim;
  logic pool_room;
  logic reserve_room;
  logic allow;
  logic grant;
  logic deny;
  source_e source;
  logic [WIDE_W-1:0] pool_size;
  logic [WIDE_W-1:0] pool_limit;
  logic cfg_on_grant;
  logic cfg_on_release;
  logic [WIDE_W-1:0] release_term;
  logic [WIDE_W-1:0] cfg_term;
  logic [WIDE_W-1:0] others_change;
  logic grant_above;
  logic [WIDE_W-1:0] others_change_q;
  logic granted_q;
  logic grant_above_q;
  logic [PAGE_COUNT_W-1:0] release_level;
  logic [PAGE_COUNT_W-1:0] release_floor;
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
    pool_limit = pool_size + reserved;
  end

  // Half of a split minimum for each direction, the odd page outbound
  function automatic logic [PAGE_COUNT_W-1:0] part_of(input logic [PAGE_COUNT_W-1:0] minimum,
                                                      input dir_e dir);
    return dir == DIR_IN ? minimum >> 1 : minimum - (minimum >> 1);
  endfunction

  function automatic logic [WIDE_W-1:0] held_or_part(input logic [PAGE_COUNT_W-1:0] used,
                                                     input logic [PAGE_COUNT_W-1:0] part);
    return WIDE_W'(used > part ? used : part);
  endfunction

  // Grant rule
  assign grant_used = used_total[grant_tenant];
  assign grant_split = min_split[grant_tenant];
  assign grant_level = grant_split ? used_dir[grant_tenant][grant_dir] : grant_used;
  assign grant_floor = grant_split ? min_part[grant_tenant][grant_dir] : min_pages[grant_tenant];
  assign grant_claim = held_or_part(
      used_dir[grant_tenant][DIR_OUT], min_part[grant_tenant][DIR_OUT]
  ) + held_or_part(
      used_dir[grant_tenant][DIR_IN], min_part[grant_tenant][DIR_IN]
  );
  assign reserve_limit = grant_dir == DIR_IN ? reserve_in : reserve_out;
  assign within_quota = grant_used < quota_pages[grant_tenant];
  assign within_min = grant_level < grant_floor;
  assign within_claim = !grant_split || grant_claim < WIDE_W'(quota_pages[grant_tenant]);
  // Pages above the minimums, less those lent by the reserves, are below the pool size
  assign pool_room = pool_size != '0 && above_now < pool_limit;
  assign reserve_room = reserve_used[grant_dir] < reserve_limit;

  // A split tenant takes pages above a half only from the quota left after its other half, so a
  // backlog in one direction cannot take the pages kept for the other.
  assign allow = within_quota && (within_min || (within_claim && (pool_room || reserve_room)));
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

  // Pages above the minimum, or above each half of a split minimum
  function automatic logic [WIDE_W-1:0] above(input logic [WIDE_W-1:0] used,
                                              input logic [PAGE_COUNT_W-1:0] minimum);
    return used > WIDE_W'(minimum) ? used - WIDE_W'(minimum) : '0;
  endfunction

  function automatic logic [WIDE_W-1:0] tenant_above(input logic [WIDE_W-1:0] used[DIRS],
                                                     input logic [PAGE_COUNT_W-1:0] minimum,
                                                     input logic split);
    if (split) begin
      return above(used[DIR_OUT], part_of(minimum, DIR_OUT)) +
          above(used[DIR_IN], part_of(minimum, DIR_IN));
    end
    return above(used[DIR_OUT] + used[DIR_IN], minimum);
  endfunction

  // Change of the tenants released or configured this cycle, before any grant
  always_comb begin
    logic [PAGE_COUNT_W-1:0] cfg_min;
    logic cfg_split;
    logic [WIDE_W-1:0] held[DIRS];
    logic [WIDE_W-1:0] held_after[DIRS];
    logic [PAGE_COUNT_W-1:0] min_after;
    logic split_after;

    cfg_min = tenant_cfg.cfg.buf_min_pages;
    cfg_split = tenant_cfg.cfg.buf_min_split;
    cfg_on_release = tenant_cfg.valid && tenant_cfg.tenant == release_tenant;

    // Release tenant, with its configuration
    for (int d = 0; d < DIRS; d++) begin
      held[d] = WIDE_W'(used_dir[release_tenant][d]);
      held_after[d] = held[d] - (release_dir == dir_e'(d) ? WIDE_W'(release_pages) : '0);
    end
    min_after = cfg_on_release ? cfg_min : min_pages[release_tenant];
    split_after = cfg_on_release ? cfg_split : min_split[release_tenant];
    release_term = tenant_above(held_after, min_after, split_after) -
        tenant_above(held, min_pages[release_tenant], min_split[release_tenant]);

    // Configured tenant without a release
    for (int d = 0; d < DIRS; d++) begin
      held[d] = WIDE_W'(used_dir[tenant_cfg.tenant][d]);
    end
    cfg_term = tenant_above(held, cfg_min, cfg_split) -
        tenant_above(held, min_pages[tenant_cfg.tenant], min_split[tenant_cfg.tenant]);

    others_change = '0;
    if (release_accept) begin
      others_change = release_term;
    end
    if (tenant_cfg.valid && !(release_accept && cfg_on_release)) begin
      others_change = others_change + cfg_term;
    end
  end

  // A granted page adds one page above the minimum when the tenant's level after its release
  // reaches its floor after its TENANT_SET. Taking the grant last keeps the 64-way select of the
  // grant tenant off the sum of the terms.
  always_comb begin
    logic [PAGE_COUNT_W-1:0] cfg_min;
    logic split_after;
    logic [PAGE_COUNT_W-1:0] returned;
    logic [PAGE_COUNT_W-1:0] level_after;
    logic [PAGE_COUNT_W-1:0] floor_after;

    cfg_min = tenant_cfg.cfg.buf_min_pages;
    cfg_on_grant = tenant_cfg.valid && tenant_cfg.tenant == grant_tenant;
    split_after = cfg_on_grant ? tenant_cfg.cfg.buf_min_split : grant_split;
    returned = '0;
    if (release_accept && release_tenant == grant_tenant
        && (!split_after || release_dir == grant_dir)) begin
      returned = release_pages;
    end
    level_after = (split_after ? used_dir[grant_tenant][grant_dir] : grant_used) - returned;
    floor_after = grant_floor;
    if (cfg_on_grant) begin
      floor_after = split_after ? part_of(cfg_min, grant_dir) : cfg_min;
    end
    grant_above = level_after >= floor_after;
  end

  // Released pages above the minimum or the half, under the rule before any TENANT_SET
  assign release_level = min_split[release_tenant] ? used_dir[release_tenant][release_dir]
      : used_total[release_tenant];
  assign release_floor = min_split[release_tenant] ? min_part[release_tenant][release_dir]
      : min_pages[release_tenant];
  assign release_return = above(
      WIDE_W'(release_level), release_floor
  ) - above(
      WIDE_W'(release_level) - WIDE_W'(release_pages), release_floor
  );

  // Count the pages above the minimums one cycle late and add the last change where it is read,
  // because the grant term comes too late in the cycle for the sum
  assign above_now = WIDE_W'(above_min) + others_change_q + WIDE_W'(granted_q && grant_above_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
      grant_above_q <= 1'b0;
      others_change_q <= '0;
    end else begin
      granted_q <= grant;
      grant_above_q <= grant_above;
      others_change_q <= others_change;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_min <= '0;
      for (int d = 0; d < DIRS; d++) begin
        reserve_used[d] <= '0;
      end
    end else begin
      above_min <= PAGE_COUNT_W'(above_now);

      // Released pages above the minimum or half repay the reserve first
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
      min_sum   <= '0;
      min_split <= '0;
      for (int t = 0; t < TENANT_COUNT; t++) begin
        min_pages[t]   <= '0;
        quota_pages[t] <= '0;
        for (int d = 0; d < DIRS; d++) begin
          min_part[t][d] <= '0;
        end
      end
    end else if (tenant_cfg.valid) begin
      min_sum <= min_sum - WIDE_W'(min_pages[tenant_cfg.tenant])
          + WIDE_W'(tenant_cfg.cfg.buf_min_pages);
      min_pages[tenant_cfg.tenant] <= tenant_cfg.cfg.buf_min_pages;
      min_split[tenant_cfg.tenant] <= tenant_cfg.cfg.buf_min_split;
      for (int d = 0; d < DIRS; d++) begin
        min_part[tenant_cfg.tenant][d] <= part_of(tenant_cfg.cfg.buf_min_pages, dir_e'(d));
      end
      quota_pages[tenant_cfg.tenant] <= tenant_cfg.cfg.buf_quota_pages;
    end
  end

  assign occupancy = used_dir;

endmodule
