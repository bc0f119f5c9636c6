// DRR of both directions with token buckets and in-flight limits
module mcx_drr
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] quantum,
    input logic [23:0] inflight_limit_out,
    input logic [23:0] inflight_limit_in,

    mcx_tenant_cfg_if.sink tenant_cfg,

    input logic [QUEUES-1:0] queue_nonempty,
    input logic              allow,

    output logic pick_valid,
    output dir_e pick_dir,
    output queue_t pick_queue,
    output list_t [DIRS-1:0] current_list,
    input pkt_len_t pick_length,

    input logic     return_valid,
    input dir_e     return_dir,
    input pkt_len_t return_length,

    // Flushed packets skip DRR, but commit returns their bytes too
    input logic     flush_charge_valid,
    input dir_e     flush_charge_dir,
    input pkt_len_t flush_charge_length,

    // Outbound packets parked at their lease end, picked again later
    input logic     park_refund_valid,
    input pkt_len_t park_refund_length,

    // ESP growth from dispatch, owed by its queue until the queue's next grant
    input logic                  growth_valid,
    input queue_t                growth_queue,
    input logic   [GROWTH_W-1:0] growth_bytes
);

  logic [TENANTS-1:0][WEIGHT_W-1:0] weight;
  logic [QUEUES-1:0] conforming;
  logic [INFLIGHT_W-1:0] inflight[DIRS];
  logic [DIRS-1:0][23:0] limit;
  logic [DIRS-1:0] open;
  logic [DIRS-1:0] serve;
  logic [DIRS-1:0] grant;
  tenant_t current[DIRS];
  logic [OWED_W-1:0] owed[QUEUES];
  pkt_len_t charge_length[DIRS];
  // verilator lint_off UNUSEDSIGNAL
  drr_state_e state[DIRS];
  // verilator lint_on UNUSEDSIGNAL
  logic last_in;

  assign limit[DIR_OUT] = inflight_limit_out;
  assign limit[DIR_IN]  = inflight_limit_in;

  // Weights from TENANT_SET, 1 after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        weight[t] <= WEIGHT_W'(1);
      end
    end else if (tenant_cfg.valid) begin
      weight[tenant_cfg.tenant] <= tenant_cfg.cfg.weight;
    end
  end

  mcx_token_bucket u_buckets (
      .clk          (clk),
      .rst_n        (rst_n),
      .config_valid (tenant_cfg.valid),
      .config_tenant(tenant_cfg.tenant),
      .config_enable(tenant_cfg.cfg.rate_enable),
      .config_rate  (tenant_cfg.cfg.rate),
      .config_burst (tenant_cfg.cfg.burst),
      .charge_valid (pick_valid),
      .charge_queue (pick_queue),
      .charge_length(pick_length),
      .conforming   (conforming)
  );

  for (genvar d = 0; d < DIRS; d++) begin : g_dir
    logic [TENANTS-1:0] eligible;

    for (genvar t = 0; t < TENANTS; t++) begin : g_queue
      assign eligible[t] = queue_nonempty[2*t+d] && conforming[2*t+d];
    end

    // Closed while the bytes in flight exceed the limit
    assign open[d] = inflight[d] <= INFLIGHT_W'(limit[d]);

    mcx_drr_dir u_dir (
        .clk         (clk),
        .rst_n       (rst_n),
        .eligible    (eligible),
        .open        (open[d]),
        .weight      (weight),
        .quantum     (quantum),
        .serve       (serve[d]),
        .current     (current[d]),
        .grant       (grant[d]),
        .grant_length(charge_length[d]),
        .state       (state[d])
    );

    assign current_list[d]  = queue_list(current[d], dir_e'(d));

    // Charge the frame and what its queue owes, so the deficit counts the bytes that leave. The
    // owed word is selected by the registered current queue, off the grant path.
    assign charge_length[d] = pick_length + pkt_len_t'(owed[queue_t'(current_list[d])]);

    // Count picked and flushed bytes until commit returns them
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight[d] <= '0;
      end else begin
        inflight[d] <= inflight[d] +
            (grant[d] ? INFLIGHT_W'(pick_length) : '0) +
            (flush_charge_valid && flush_charge_dir == dir_e'(d) ?
                INFLIGHT_W'(flush_charge_length) : '0) -
            (return_valid && return_dir == dir_e'(d) ? INFLIGHT_W'(return_length) : '0) -
            (park_refund_valid && d == DIR_OUT ? INFLIGHT_W'(park_refund_length) : '0);
      end
    end
  end

  // Two-way round robin for the dispatch slot
  always_comb begin
    grant = '0;
    if (allow) begin
      if (serve[DIR_OUT] && serve[DIR_IN]) begin
        grant[last_in?DIR_OUT : DIR_IN] = 1'b1;
      end else begin
        grant = serve;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_in <= 1'b1;
    end else if (grant != '0) begin
      last_in <= grant[DIR_IN];
    end
  end

  // Collect growth until the queue's next grant, which charges and clears it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '{default: '0};
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        logic [OWED_W:0] sum;
        sum = (OWED_W + 1)'(owed[q]);
        if (pick_valid && pick_queue == queue_t'(q)) begin
          sum = '0;
        end
        if (growth_valid && growth_queue == queue_t'(q)) begin
          sum = sum + (OWED_W + 1)'(growth_bytes);
        end
        owed[q] <= sum[OWED_W] ? '1 : sum[OWED_W-1:0];
      end
    end
  end

  assign pick_valid = grant != '0;
  assign pick_dir   = grant[DIR_IN] ? DIR_IN : DIR_OUT;
  assign pick_queue = queue_t'(current_list[pick_dir]);

endmodule
