// Admission quota proof checker

module mcx_admission_formal_chk
  import mcx_pkg::*;
#(
    parameter int unsigned TENANT_COUNT = TENANTS
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       grant,
    input tenant_t                    grant_tenant,
    input logic    [PAGE_COUNT_W-1:0] used_total  [TENANT_COUNT],
    input logic    [PAGE_COUNT_W-1:0] used_dir    [TENANT_COUNT][DIRS],
    input logic    [PAGE_COUNT_W-1:0] quota_pages [TENANT_COUNT],
    input logic                       cfg_valid,
    input tenant_t                    cfg_tenant
);

  logic [TENANT_COUNT-1:0] lowered;

  // Track tenants whose quota was set below their use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lowered <= '0;
    end else begin
      for (int t = 0; t < TENANT_COUNT; t++) begin
        if (cfg_valid && cfg_tenant == tenant_t'(t)) begin
          lowered[t] <= 1'b1;
        end else if (used_total[t] <= quota_pages[t]) begin
          lowered[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_grant_within_quota :
      assert (!grant || used_total[grant_tenant] < quota_pages[grant_tenant]);
    end
  end

  for (genvar t = 0; t < TENANT_COUNT; t++) begin : g_tenant
    always_comb begin
      if (rst_n) begin
        a_charged_within_quota : assert (used_total[t] <= quota_pages[t] || lowered[t]);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_total_is_sum : assert (used_total[t] == used_dir[t][DIR_OUT] + used_dir[t][DIR_IN]);
      end
    end
  end

  // Reach a tenant at its quota that another grant would exceed
  always_comb begin
    if (rst_n) begin
      c_full_quota : cover (used_total[0] == quota_pages[0] && used_total[0] != '0 && !lowered[0]);
    end
  end

endmodule

bind mcx_admission mcx_admission_formal_chk #(
    .TENANT_COUNT(TENANT_COUNT)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .grant_tenant(grant_tenant),
    .used_total(used_total),
    .used_dir(used_dir),
    .quota_pages(quota_pages),
    .cfg_valid(tenant_cfg.valid),
    .cfg_tenant(tenant_cfg.tenant)
);
