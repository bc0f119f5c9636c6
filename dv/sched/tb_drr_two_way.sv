// DRR direction round robin

`timescale 1ns / 1ps

module tb_drr_two_way;
  import mcx_pkg::*;
  import mcx_sched_pkg::*;

  localparam int TENANT_FIRST = 1;
  localparam int TENANT_LAST = 4;
  localparam int FRAME_BYTES = 64;
  localparam int PICKS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [QUEUES-1:0] queue_nonempty;
  logic allow;
  logic pick_valid;
  dir_e pick_dir;
  queue_t pick_queue;
  list_t [DIRS-1:0] current_list;
  logic return_valid;
  dir_e return_dir;

  mcx_tenant_cfg_if tenant_cfg ();

  int errors = 0;
  int picks[DIRS];
  int repeats = 0;
  int allow_percent;
  logic have_last;
  dir_e last_dir;
  longint cycle = 0;

  always #1 clk = ~clk;

  mcx_drr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .quantum            (16'd1024),
      .inflight_limit_out (24'hffffff),
      .inflight_limit_in  (24'hffffff),
      .tenant_cfg         (tenant_cfg),
      .queue_nonempty     (queue_nonempty),
      .allow              (allow),
      .pick_valid         (pick_valid),
      .pick_dir           (pick_dir),
      .pick_queue         (pick_queue),
      .current_list       (current_list),
      .pick_length        (pkt_len_t'(FRAME_BYTES)),
      .return_valid       (return_valid),
      .return_dir         (return_dir),
      .return_length      (pkt_len_t'(FRAME_BYTES)),
      .flush_charge_valid (1'b0),
      .flush_charge_dir   (DIR_OUT),
      .flush_charge_length('0),
      .park_refund_valid  (1'b0),
      .park_refund_length ('0),
      .growth_valid       (1'b0),
      .growth_queue       ('0),
      .growth_bytes       ('0)
  );

  function automatic void fail(string message);
    $display("ERROR [%0d] %s", cycle, message);
    errors++;
  endfunction

  task automatic configure(int tenant);
    @(negedge clk);
    tenant_cfg.valid = 1'b1;
    tenant_cfg.tenant = tenant_t'(tenant);
    tenant_cfg.cfg = '0;
    tenant_cfg.cfg.weight = WEIGHT_W'(1);
    @(negedge clk);
    tenant_cfg.valid = 1'b0;
  endtask

  // Return every pick's bytes a cycle later
  always @(posedge clk) begin
    cycle <= cycle + 1;
    return_valid <= rst_n && pick_valid;
    return_dir <= pick_dir;
  end

  // Offer the slot in most cycles, with gaps as dispatch credits make them
  always @(posedge clk) begin
    allow <= rst_n && $urandom_range(99) < allow_percent;
  end

  // Count the picks of each direction and the picks that repeat a direction
  always @(posedge clk) begin
    if (rst_n && pick_valid) begin
      if (int'(pick_queue) % 2 != int'(pick_dir)) fail("pick of a queue of the other direction");
      picks[pick_dir]++;
      if (have_last && pick_dir == last_dir) repeats++;
      have_last <= 1'b1;
      last_dir  <= pick_dir;
    end
  end

  initial begin
    int watchdog;
    watchdog = 200000;
    repeat (watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("allow=%d", allow_percent)) allow_percent = 70;
    tenant_cfg.valid = 1'b0;
    tenant_cfg.tenant = '0;
    tenant_cfg.cfg = '0;
    queue_nonempty = '0;
    have_last = 1'b0;
    picks[DIR_OUT] = 0;
    picks[DIR_IN] = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) configure(t);
    $display("tenants %0d to %0d backlogged in both directions, slot offered %0d %% of cycles",
             TENANT_FIRST, TENANT_LAST, allow_percent);
    @(negedge clk);
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) begin
      queue_nonempty[2*t+int'(DIR_OUT)] = 1'b1;
      queue_nonempty[2*t+int'(DIR_IN)]  = 1'b1;
    end
    while (picks[DIR_OUT] + picks[DIR_IN] < PICKS) @(posedge clk);
    $display("%0d outbound and %0d inbound picks, %0d repeats", picks[DIR_OUT], picks[DIR_IN],
             repeats);

    // A direction may lose the slot while it moves to its next queue, but never for long
    foreach (picks[d]) begin
      if (picks[d] * 100 < PICKS * 45)
        fail($sformatf("direction %0d took %0d of %0d picks", d, picks[d], PICKS));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
