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
    input logic    [PAGE_COUNT_W-1:0] quota_pages [TENANT_COUNT],
    input logic    [PAGE_COUNT_W-1:0] above_min,
    input logic                       cfg_valid,
    input tenant_t                    cfg_tenant
);

  localparam int unsigned SUM_W = PAGE_COUNT_W + 4;

  logic [TENANT_COUNT-1:0] lowered;
  logic [TENANT_COUNT-1:0] claim_lowered;
  logic [SUM_W-1:0] part[TENANT_COUNT][DIRS];
  logic [SUM_W-1:0] claim[TENANT_COUNT];
  logic [SUM_W-1:0] above_sum;

  // Split each minimum and sum the pages above the halves
  always_comb begin
    above_sum = '0;
    for (int t = 0; t < TENANT_COUNT; t++) begin
      part[t][DIR_IN] = SUM_W'(min_pages[t] >> 1);
      part[t][DIR_OUT] = SUM_W'(min_pages[t]) - part[t][DIR_IN];
      claim[t] = '0;
      for (int d = 0; d < DIRS; d++) begin
        if (SUM_W'(used_dir[t][d]) > part[t][d]) begin
          above_sum = above_sum + SUM_W'(used_dir[t][d]) - part[t][d];
          claim[t]  = claim[t] + SUM_W'(used_dir[t][d]);
        end else begin
          claim[t] = claim[t] + part[t][d];
        end
      end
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

  // Grant and refusal rule
  always_comb begin
    if (rst_n) begin
      a_grant_within_quota :
      assert (!grant || used_total[grant_tenant] < quota_pages[grant_tenant]);
      a_grant_within_claim :
      assert (!grant || SUM_W'(used_dir[grant_tenant][grant_dir]) < part[grant_tenant][grant_dir]
          || claim[grant_tenant] < SUM_W'(quota_pages[grant_tenant]));
      a_half_never_denied :
      assert (!deny || SUM_W'(used_dir[grant_tenant][grant_dir]) >= part[grant_tenant][grant_dir]
          || used_total[grant_tenant] >= quota_pages[grant_tenant]);
      a_above_min_exact : assert (SUM_W'(above_min) == above_sum);
    end
  end

  for (genvar t = 0; t < TENANT_COUNT; t++) begin : g_tenant
    always_comb begin
      if (rst_n) begin
        a_charged_within_quota : assert (used_total[t] <= quota_pages[t] || lowered[t]);
        a_claim_within_quota : assert (claim[t] <= SUM_W'(quota_pages[t]) || claim_lowered[t]);
        a_part_is_half_out : assert (SUM_W'(min_part[t][DIR_OUT]) == part[t][DIR_OUT]);
        a_part_is_half_in : assert (SUM_W'(min_part[t][DIR_IN]) == part[t][DIR_IN]);
        a_total_is_sum : assert (used_total[t] == used_dir[t][DIR_OUT] + used_dir[t][DIR_IN]);
      end
    end
  end

  // Reach a tenant at its quota, and an inbound half kept while outbound holds the rest
  always_comb begin
    if (rst_n) begin
      c_full_quota : cover (used_total[0] == quota_pages[0] && used_total[0] != '0 && !lowered[0]);
      c_half_kept :
      cover (grant && grant_tenant == '0 && grant_dir == DIR_IN && !claim_lowered[0]
          && claim[0] == SUM_W'(quota_pages[0]) && SUM_W'(used_dir[0][DIR_OUT]) > part[0][DIR_OUT]);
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
    .quota_pages(quota_pages),
    .above_min(above_min),
    .cfg_valid(tenant_cfg.valid),
    .cfg_tenant(tenant_cfg.tenant)
);
