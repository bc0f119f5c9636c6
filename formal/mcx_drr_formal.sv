// DRR progress proof harness

module mcx_drr_formal
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
#(
    parameter int unsigned TENANT_COUNT = 4,
    parameter int unsigned WEIGHT_MAX = 2,
    parameter int unsigned QUANTUM_MAX = 16,
    parameter int unsigned LENGTH_MIN = 8,
    parameter int unsigned LENGTH_MAX = 16,
    parameter int unsigned PROGRESS_BOUND = 28
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic     [TENANT_COUNT-1:0]               eligible,
    input logic                                      open,
    input logic     [TENANT_COUNT-1:0][WEIGHT_W-1:0] weight,
    input logic     [            15:0]               quantum,
    input logic                                      offer,
    input pkt_len_t                                  grant_length
);

  localparam int unsigned WaitWidth = $clog2(PROGRESS_BOUND + 2);

  logic initialized = 1'b0;
  logic serve;
  logic grant;
  tenant_t current;
  // verilator lint_off UNUSEDSIGNAL
  drr_state_e state;
  // verilator lint_on UNUSEDSIGNAL
  logic [WaitWidth-1:0] waited[TENANT_COUNT];

  // Start in reset
  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  // Keep weight times quantum within one visit's credit and at least one frame
  always_comb begin
    assume (quantum >= 16'(LENGTH_MAX) && quantum <= 16'(QUANTUM_MAX));
    assume (grant_length >= PKT_LEN_W'(LENGTH_MIN) && grant_length <= PKT_LEN_W'(LENGTH_MAX));
    for (int t = 0; t < TENANT_COUNT; t++) begin
      assume (weight[t] <= WEIGHT_W'(WEIGHT_MAX));
    end
  end

  // Grant whenever the direction serves and holds the dispatch slot
  assign grant = serve && offer;

  mcx_drr_dir #(
      .TENANT_COUNT(TENANT_COUNT)
  ) u_dir (
      .clk         (clk),
      .rst_n       (rst_n),
      .eligible    (eligible),
      .open        (open),
      .weight      (weight),
      .quantum     (quantum),
      .serve       (serve),
      .current     (current),
      .grant       (grant),
      .grant_length(grant_length),
      .state       (state)
  );

  // Count the slots an eligible queue of an open direction waits
  always_ff @(posedge clk) begin
    for (int q = 0; q < TENANT_COUNT; q++) begin
      if (!rst_n || !eligible[q] || (grant && current == tenant_t'(q))) begin
        waited[q] <= '0;
      end else if (open && offer && waited[q] <= WaitWidth'(PROGRESS_BOUND)) begin
        waited[q] <= waited[q] + 1'b1;
      end
    end
  end

  for (genvar q = 0; q < TENANT_COUNT; q++) begin : g_progress
    always_comb begin
      if (rst_n) begin
        a_progress : assert (waited[q] <= WaitWidth'(PROGRESS_BOUND));
      end
    end
  end

  // Reach the bound itself, so it is tight
  always_comb begin
    if (rst_n) begin
      c_bound_reached : cover (waited[0] == WaitWidth'(PROGRESS_BOUND));
      c_debt_carried : cover (u_dir.state == DRR_LOAD && u_dir.next_debt != '0);
    end
  end

endmodule
