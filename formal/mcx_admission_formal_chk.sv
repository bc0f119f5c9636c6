// Admission quota proof checker

module mcx_admission_formal_chk
  import mcx_pkg::*;
#(
    parameter int unsigned TENANT_COUNT = TENANTS
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       grant,
    input logic                       deny,
    input tenant_t                    grant_tenant,
    input dir_e                       grant_dir,
    input logic    [PAGE_COUNT_W-1:0] used_total  [TENANT_COUNT],
    input logic    [PAGE_COUNT_W-1:0] used_dir    [TENANT_COUNT][DIRS],
    input logic    [PAGE_COUNT_W-1:0] min_pages   [TENANT_COUNT],
    input logic    [PAGE_COUNT_W-1:0] min_part    [TENANT_COUNT][DIRS],
    input logic    [TENANT_COUNT-1:0] min_split,
    input logic    [PAGE_COUNT_W-1:0] quota_pages [TENANT_COUNT],
    input logic                       cfg_valid,
    input tenant_t                    cfg_tenant
);

  localparam int unsigned SUM_W = PAGE_COUNT_W + 4;

  logic [TENANT_COUNT-1:0] lowered;
  logic [TENANT_COUNT-1:0] claim_lowered;
  logic [SUM_W-1:0] part[TENANT_COUNT][DIRS];
  logic [SUM_W-1:0] claim[TENANT_COUNT];
  logic [SUM_W-1:0] grant_level;
  logic [SUM_W-1:0] grant_floor;

  // Split each minimum and count each direction as its pages or its half
  always_comb begin
    for (int t = 0; t < TENANT_COUNT; t++) begin
      part[t][DIR_IN] = SUM_W'(min_pages[t] >> 1);
      part[t][DIR_OUT] = SUM_W'(min_pages[t]) - part[t][DIR_IN];
      claim[t] = '0;
      for (int d = 0; d < DIRS; d++) begin
        if (SUM_W'(used_dir[t][d]) > part[t][d]) begin
          claim[t] = claim[t] + SUM_W'(used_dir[t][d]);
        end else begin
          claim[t] = claim[t] + part[t][d];
        end
      end
    end
  end

  // Pick the level and minimum that the grant tenant's rule compares
  always_comb begin
    if (min_split[grant_tenant]) begin
      grant_level = SUM_W'(used_dir[grant_tenant][grant_dir]);
      grant_floor = part[grant_tenant][grant_dir];
    end else begin
      grant_level = SUM_W'(used_total[grant_tenant]);
      grant_floor = SUM_W'(min_pages[grant_tenant]);
    end
  end

  // Track tenants whose quota or minimum was set below their use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lowered <= '0;
      claim_lowered <= '0;
    end else begin
      for (int t = 0; t < TENANT_COUNT; t++) begin
        if (cfg_valid && cfg_tenant == tenant_t'(t)) begin
          lowered[t] <= 1'b1;
          claim_lowered[t] <= 1'b1;
        end else begin
          if (used_total[t] <= quota_pages[t]) lowered[t] <= 1'b0;
          if (claim[t] <= SUM_W'(quota_pages[t])) claim_lowered[t] <= 1'b0;
        end
      end
    end
  end

  // Check the grant and refusal rule
  always_comb begin
    if (rst_n) begin
      a_grant_within_quota :
      assert (!grant || used_total[grant_tenant] < quota_pages[grant_tenant]);
      a_grant_within_claim :
      assert (!grant || !min_split[grant_tenant]
          || SUM_W'(used_dir[grant_tenant][grant_dir]) < part[grant_tenant][grant_dir]
          || claim[grant_tenant] < SUM_W'(quota_pages[grant_tenant]));
      a_min_never_denied :
      assert (!deny || grant_level >= grant_floor
          || used_total[grant_tenant] >= quota_pages[grant_tenant]);
    end
  end

  for (genvar t = 0; t < TENANT_COUNT; t++) begin : g_tenant
    always_comb begin
      if (rst_n) begin
        a_charged_within_quota : assert (used_total[t] <= quota_pages[t] || lowered[t]);
        a_claim_within_quota :
        assert (!min_split[t] || claim[t] <= SUM_W'(quota_pages[t]) || claim_lowered[t]);
        a_part_is_half_out : assert (SUM_W'(min_part[t][DIR_OUT]) == part[t][DIR_OUT]);
        a_part_is_half_in : assert (SUM_W'(min_part[t][DIR_IN]) == part[t][DIR_IN]);
        a_total_is_sum : assert (used_total[t] == used_dir[t][DIR_OUT] + used_dir[t][DIR_IN]);
      end
    end
  end

  // Reach a tenant at its quota, a split half kept, and a shared minimum held by one direction
  always_comb begin
    if (rst_n) begin
      c_full_quota : cover (used_total[0] == quota_pages[0] && used_total[0] != '0 && !lowered[0]);
      c_half_kept :
      cover (grant && grant_tenant == '0 && grant_dir == DIR_IN && min_split[0]
          && !claim_lowered[0] && claim[0] == SUM_W'(quota_pages[0])
          && SUM_W'(used_dir[0][DIR_OUT]) > part[0][DIR_OUT]);
      c_shared_taken :
      cover (grant && grant_tenant == '0 && grant_dir == DIR_OUT && !min_split[0]
          && used_dir[0][DIR_IN] == '0 && used_total[0] == min_pages[0] - 1'b1
          && SUM_W'(min_pages[0]) > part[0][DIR_OUT] + 1);
    end
  end

endmodule

bind mcx_admission mcx_admission_formal_chk #(
    .TENANT_COUNT(TENANT_COUNT)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .deny(deny),
    .grant_tenant(grant_tenant),
    .grant_dir(grant_dir),
    .used_total(used_total),
    .used_dir(used_dir),
    .min_pages(min_pages),
    .min_part(min_part),
    .min_split(min_split),
    .quota_pages(quota_pages),
    .cfg_valid(tenant_cfg.valid),
    .cfg_tenant(tenant_cfg.tenant)
);
