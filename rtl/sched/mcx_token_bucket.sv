// Token buckets of all queues
module mcx_token_bucket
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    config_valid,
    input tenant_t config_tenant,
    input logic    config_enable,
    input logic [15:0] config_rate,
    input logic [23:0] config_burst,

    input logic     charge_valid,
    input queue_t   charge_queue,
    input pkt_len_t charge_length,

    output logic [QUEUES-1:0] conforming
);

  logic signed [BUCKET_W-1:0] bucket[QUEUES];
  logic [TENANTS-1:0] enable;
  logic [TENANTS-1:0][15:0] rate;
  logic [TENANTS-1:0][23:0] burst;
  queue_t sweep;
  tenant_t sweep_tenant;
  logic signed [BUCKET_W-1:0] sweep_cap;
  logic signed [BUCKET_W-1:0] topped;
  logic signed [BUCKET_W-1:0] charge_base;
  logic signed [BUCKET_W-1:0] charged;

  // Top up one queue a cycle by the tokens of a whole sweep
  assign sweep_tenant = sweep[QUEUE_W-1:1];
  assign sweep_cap = $signed({1'b0, burst[sweep_tenant], 8'h00});
  always_comb begin
    topped = bucket[sweep] + $signed(BUCKET_W'({rate[sweep_tenant], SWEEP_SHIFT'(0)}));
    if (topped > sweep_cap) begin
      topped = sweep_cap;
    end
  end

  // Charge the frame length, after the top-up when both hit one queue
  assign charge_base = charge_queue == sweep ? topped : bucket[charge_queue];
  assign charged = charge_base - $signed(BUCKET_W'({charge_length, 8'h00}));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep  <= '0;
      enable <= '0;
      for (int t = 0; t < TENANTS; t++) begin
        rate[t]  <= '0;
        burst[t] <= '0;
      end
      bucket <= '{default: '0};
    end else begin
      sweep <= sweep + 1'b1;
      bucket[sweep] <= topped;
      if (charge_valid) begin
        bucket[charge_queue] <= charged;
      end

      // A new setting starts both buckets full
      if (config_valid) begin
        enable[config_tenant] <= config_enable;
        rate[config_tenant]   <= config_rate;
        burst[config_tenant]  <= config_burst;
        for (int d = 0; d < DIRS; d++) begin
          bucket[{config_tenant, d[0]}] <= $signed({1'b0, config_burst, 8'h00});
        end
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_conforming
    assign conforming[q] = !enable[q/2] || !bucket[q][BUCKET_W-1];
  end

endmodule
