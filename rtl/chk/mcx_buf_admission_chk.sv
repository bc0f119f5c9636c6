// Admission quota checker

module mcx_buf_admission_chk
  import mcx_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       grant,
    input logic                       deny,
    input tenant_t                    grant_tenant,
    input dir_e                       grant_dir,
    input logic    [PAGE_COUNT_W-1:0] used_total  [TENANTS],
    input logic    [PAGE_COUNT_W-1:0] used_dir    [TENANTS][DIRS],
    input logic    [PAGE_COUNT_W-1:0] min_pages   [TENANTS],
    input logic    [PAGE_COUNT_W-1:0] min_part    [TENANTS][DIRS],
    input logic    [     TENANTS-1:0] min_split,
    input logic    [PAGE_COUNT_W-1:0] quota_pages [TENANTS],
    input logic    [PAGE_COUNT_W-1:0] above_min,
    input logic                       cfg_valid,
    input tenant_t                    cfg_tenant
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [TENANTS-1:0] lowered;
  logic [TENANTS-1:0] claim_lowered;
  int unsigned part[TENANTS][DIRS];
  int unsigned claim[TENANTS];
  int unsigned above_sum;
  int unsigned grant_level;
  int unsigned grant_floor;

  // Sum the pages above each minimum, or above both halves of a split one
  always_comb begin
    above_sum = 0;
    for (int t = 0; t < TENANTS; t++) begin
      part[t][DIR_IN] = int'(min_pages[t]) / 2;
      part[t][DIR_OUT] = int'(min_pages[t]) - part[t][DIR_IN];
      claim[t] = 0;
      for (int d = 0; d < DIRS; d++) begin
        if (int'(used_dir[t][d]) > part[t][d]) begin
          if (min_split[t]) above_sum += int'(used_dir[t][d]) - part[t][d];
          claim[t] += int'(used_dir[t][d]);
        end else begin
          claim[t] += part[t][d];
        end
      end
      if (!min_split[t] && used_total[t] > min_pages[t]) begin
        above_sum += int'(used_total[t]) - int'(min_pages[t]);
      end
    end
  end

  // Pick the level and minimum that the grant tenant's rule compares
  always_comb begin
    if (min_split[grant_tenant]) begin
      grant_level = int'(used_dir[grant_tenant][grant_dir]);
      grant_floor = part[grant_tenant][grant_dir];
    end else begin
      grant_level = int'(used_total[grant_tenant]);
      grant_floor = int'(min_pages[grant_tenant]);
    end
  end

  // Track tenants whose quota or minimum was set below their use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lowered <= '0;
      claim_lowered <= '0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (cfg_valid && cfg_tenant == tenant_t'(t)) begin
          lowered[t] <= 1'b1;
          claim_lowered[t] <= 1'b1;
        end else begin
          if (used_total[t] <= quota_pages[t]) lowered[t] <= 1'b0;
          if (claim[t] <= int'(quota_pages[t])) claim_lowered[t] <= 1'b0;
        end
      end
    end
  end

  a_grant_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant |-> used_total[grant_tenant] < quota_pages[grant_tenant])
  else $error("grant to tenant %0d at its quota", grant_tenant);

  a_grant_within_claim :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant && min_split[grant_tenant] |->
          int'(used_dir[grant_tenant][grant_dir]) < part[grant_tenant][grant_dir]
          || claim[grant_tenant] < int'(quota_pages[grant_tenant]))
  else
    $error(
        "grant to tenant %0d dir %0d above its half with no quota left", grant_tenant, grant_dir
    );

  a_min_never_denied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      deny |-> grant_level >= grant_floor || used_total[grant_tenant] >= quota_pages[grant_tenant])
  else $error("tenant %0d dir %0d refused within its minimum", grant_tenant, grant_dir);

  for (genvar t = 0; t < TENANTS; t++) begin : g_tenant
    a_charged_within_quota :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        used_total[t] <= quota_pages[t] || lowered[t])
    else $error("tenant %0d holds %0d pages over quota %0d", t, used_total[t], quota_pages[t]);

    a_claim_within_quota :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !min_split[t] || claim[t] <= int'(quota_pages[t]) || claim_lowered[t])
    else $error("tenant %0d claims %0d pages over quota %0d", t, claim[t], quota_pages[t]);

    a_part_is_half :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        int'(min_part[t][DIR_OUT]) == part[t][DIR_OUT] && int'(min_part[t][DIR_IN]) == part[t][DIR_IN])
    else
      $error(
          "tenant %0d halves %0d and %0d of minimum %0d",
          t,
          min_part[t][DIR_OUT],
          min_part[t][DIR_IN],
          min_pages[t]
      );

    a_total_is_sum :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        used_total[t] == used_dir[t][DIR_OUT] + used_dir[t][DIR_IN])
    else $error("tenant %0d total differs from its directions", t);
  end

  a_above_min_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(above_min) == above_sum)
  else $error("pages above minimums %0d, expected %0d", above_min, above_sum);

endmodule
