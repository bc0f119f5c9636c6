// Admission quota checker

module mcx_buf_admission_chk
  import mcx_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       grant,
    input tenant_t                    grant_tenant,
    input logic    [PAGE_COUNT_W-1:0] used_total  [TENANTS],
    input logic    [PAGE_COUNT_W-1:0] used_dir    [TENANTS][DIRS],
    input logic    [PAGE_COUNT_W-1:0] min_pages   [TENANTS],
    input logic    [PAGE_COUNT_W-1:0] quota_pages [TENANTS],
    input logic    [PAGE_COUNT_W-1:0] above_min,
    input logic                       cfg_valid,
    input tenant_t                    cfg_tenant
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [TENANTS-1:0] lowered;

  int unsigned above_sum;

  always_comb begin
    above_sum = 0;
    for (int t = 0; t < TENANTS; t++) begin
      if (used_total[t] > min_pages[t]) begin
        above_sum += int'(used_total[t]) - int'(min_pages[t]);
      end
    end
  end

  // Track tenants whose quota was set below their use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lowered <= '0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (cfg_valid && cfg_tenant == tenant_t'(t)) begin
          lowered[t] <= 1'b1;
        end else if (used_total[t] <= quota_pages[t]) begin
          lowered[t] <= 1'b0;
        end
      end
    end
  end

  a_grant_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant |-> used_total[grant_tenant] < quota_pages[grant_tenant])
  else $error("grant to tenant %0d at its quota", grant_tenant);

  for (genvar t = 0; t < TENANTS; t++) begin : g_tenant
    a_charged_within_quota :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        used_total[t] <= quota_pages[t] || lowered[t])
    else $error("tenant %0d holds %0d pages over quota %0d", t, used_total[t], quota_pages[t]);

    a_total_is_sum :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        used_total[t] == used_dir[t][DIR_OUT] + used_dir[t][DIR_IN])
    else $error("tenant %0d total differs from its directions", t);
  end

  a_above_min_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(above_min) == above_sum)
  else $error("pages above minimums %0d, expected %0d", above_min, above_sum);

endmodule
