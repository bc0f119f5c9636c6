// DRR charging of ESP growth

`timescale 1ns / 1ps

module tb_drr_growth;
  import mcx_pkg::*;
  import mcx_sched_pkg::*;

  localparam int WINDOW_CYCLES = 65536;
  localparam int FRAME_SLACK = 9216;
  localparam int QUANTUM = 1024;
  localparam int TENANT_FIRST = 1;
  localparam int TENANT_LAST = 8;
  localparam int OUTER_IPV4_BYTES = 20;
  localparam int ETHERNET_BYTES = 14;

  typedef struct {
    int tenant;
    int growth;
    longint due;
  } report_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [15:0] quantum;
  logic [QUEUES-1:0] queue_nonempty;
  logic allow;
  logic pick_valid;
  dir_e pick_dir;
  queue_t pick_queue;
  list_t [DIRS-1:0] current_list;
  pkt_len_t pick_length;
  logic return_valid;
  dir_e return_dir;
  pkt_len_t return_length;
  logic growth_valid;
  queue_t growth_queue;
  logic [GROWTH_W-1:0] growth_bytes;

  mcx_tenant_cfg_if tenant_cfg ();

  int weights[TENANT_LAST+1];
  int frame_lengths[TENANT_LAST+1];
  int allow_percent;
  int delay_max;
  int windows;
  int errors = 0;
  longint cycle = 0;
  longint measure_start;
  longint committed[][TENANT_LAST+1];
  longint picks[TENANT_LAST+1];
  report_t reports[$];

  always #1 clk = ~clk;

  mcx_drr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .quantum            (quantum),
      .inflight_limit_out (24'hffffff),
      .inflight_limit_in  (24'hffffff),
      .tenant_cfg         (tenant_cfg),
      .queue_nonempty     (queue_nonempty),
      .allow              (allow),
      .pick_valid         (pick_valid),
      .pick_dir           (pick_dir),
      .pick_queue         (pick_queue),
      .current_list       (current_list),
      .pick_length        (pick_length),
      .return_valid       (return_valid),
      .return_dir         (return_dir),
      .return_length      (return_length),
      .flush_charge_valid (1'b0),
      .flush_charge_dir   (DIR_OUT),
      .flush_charge_length('0),
      .park_refund_valid  (1'b0),
      .park_refund_length ('0),
      .growth_valid       (growth_valid),
      .growth_queue       (growth_queue),
      .growth_bytes       (growth_bytes)
  );

  function automatic void fail(string message);
    $display("ERROR [%0d] %s", cycle, message);
    errors++;
  endfunction

  // ESP tunnel over IPv4: outer header, ESP header, IV, trailer, ICV, and padding that brings the
  // inner packet and the two trailer bytes to a multiple of four
  function automatic int esp_growth(int frame_length);
    int payload;
    int pad;
    payload = frame_length - ETHERNET_BYTES;
    pad = (4 - (payload + 2) % 4) % 4;
    return OUTER_IPV4_BYTES + ESP_HDR_BYTES + IV_BYTES + ESP_TRAILER_BYTES + ICV_BYTES + pad;
  endfunction

  // Frame length of the picked queue, as the queue link word gives it
  always_comb begin
    int tenant;
    tenant = int'(pick_queue >> 1);
    pick_length = tenant >= TENANT_FIRST && tenant <= TENANT_LAST ?
        pkt_len_t'(frame_lengths[tenant]) : '0;
  end

  task automatic configure(int tenant, int weight);
    @(negedge clk);
    tenant_cfg.valid = 1'b1;
    tenant_cfg.tenant = tenant_t'(tenant);
    tenant_cfg.cfg = '0;
    tenant_cfg.cfg.weight = WEIGHT_W'(weight);
    @(negedge clk);
    tenant_cfg.valid = 1'b0;
  endtask

  // Return bytes a cycle after the pick, and report growth in pick order after a random delay
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      return_valid <= 1'b0;
      growth_valid <= 1'b0;
      reports.delete();
    end else begin
      return_valid  <= pick_valid;
      return_dir    <= pick_dir;
      return_length <= pick_length;

      if (pick_valid) begin
        int tenant;
        report_t report;
        tenant = int'(pick_queue >> 1);
        if (pick_dir != DIR_OUT || tenant < TENANT_FIRST || tenant > TENANT_LAST) begin
          fail($sformatf("pick of queue %0d, which holds no packet", pick_queue));
        end else begin
          report.tenant = tenant;
          report.growth = esp_growth(frame_lengths[tenant]);
          report.due = cycle + 2 + $urandom_range(delay_max);
          if (reports.size() > 0 && reports[$].due > report.due) report.due = reports[$].due;
          reports.push_back(report);
          picks[tenant]++;
          if (measure_start >= 0 && cycle >= measure_start) begin
            longint window;
            window = (cycle - measure_start) / WINDOW_CYCLES;
            if (window < windows)
              committed[window][tenant] += frame_lengths[tenant] + report.growth;
          end
        end
      end

      growth_valid <= 1'b0;
      if (reports.size() > 0 && reports[0].due <= cycle) begin
        report_t report;
        report = reports.pop_front();
        growth_valid <= 1'b1;
        growth_queue <= queue_t'(queue_list(tenant_t'(report.tenant), DIR_OUT));
        growth_bytes <= GROWTH_W'(report.growth);
      end
    end
  end

  // Offer the dispatch slot most cycles, as dispatch credits and the lanes allow
  always @(negedge clk) begin
    allow <= rst_n && $urandom_range(99) < allow_percent;
  end

  // Compare each tenant's committed bytes with its weighted share of every window
  task automatic check_windows();
    int weight_sum;
    longint largest;
    weight_sum = 0;
    largest = 0;
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) weight_sum += weights[t];
    for (int window = 0; window < windows; window++) begin
      longint total;
      total = 0;
      for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) total += committed[window][t];
      $display("window %0d: %0d committed bytes", window, total);
      for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) begin
        real share;
        real deviation;
        longint bound;
        share = real'(total) * weights[t] / weight_sum;
        deviation = real'(committed[window][t]) - share;
        bound = longint'(weights[t]) * QUANTUM + FRAME_SLACK;
        $display(
            "  tenant %0d weight %0d frame %0d: %0d bytes, share %0.1f, deviation %0.1f, bound %0d",
            t, weights[t], frame_lengths[t], committed[window][t], share, deviation, bound);
        if ((deviation < 0 ? -deviation : deviation) > largest)
          largest = longint'(deviation < 0 ? -deviation : deviation);
        if (deviation > bound || deviation < -bound)
          fail($sformatf(
               "window %0d tenant %0d: deviation %0.1f past the bound %0d",
               window,
               t,
               deviation,
               bound
               ));
      end
    end
    $display("largest deviation %0d bytes over %0d windows", largest, windows);
  endtask

  // End a run that stops making progress
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 400000;
    while (cycle < limit) @(negedge clk);
    $display("ERROR watchdog expired after %0d cycles", limit);
    $display("TEST FAILED: watchdog");
    $finish;
  end

  initial begin
    int warmup;

    if (!$value$plusargs("windows=%d", windows)) windows = 2;
    if (!$value$plusargs("allow=%d", allow_percent)) allow_percent = 85;
    if (!$value$plusargs("delay=%d", delay_max)) delay_max = 24;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 4096;
    committed = new[windows];
    measure_start = -1;

    // Weights and frame sizes of the top-level fairness mix
    weights = '{0, 1, 1, 2, 2, 4, 4, 8, 8};
    frame_lengths = '{0, 1514, 590, 590, 9212, 1514, 9212, 590, 1514};
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) picks[t] = 0;

    quantum = 16'(QUANTUM);
    queue_nonempty = '0;
    tenant_cfg.valid = 1'b0;
    tenant_cfg.tenant = '0;
    tenant_cfg.cfg = '0;
    allow = 1'b0;
    return_dir = DIR_OUT;
    return_length = '0;
    growth_queue = '0;
    growth_bytes = '0;

    // Reset, then set the weights
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) configure(t, weights[t]);
    $display("[%0d] weights set, quantum %0d bytes, growth delay up to %0d cycles", cycle, QUANTUM,
             delay_max);

    // Keep all eight outbound queues backlogged
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) queue_nonempty[2*t+int'(DIR_OUT)] = 1'b1;
    repeat (warmup) @(negedge clk);
    measure_start = cycle;
    $display("[%0d] measuring %0d windows of %0d cycles", cycle, windows, WINDOW_CYCLES);

    for (int window = 1; window <= windows; window++) begin
      while (cycle < measure_start + longint'(window) * WINDOW_CYCLES) @(negedge clk);
      $display("[%0d] window %0d closed", cycle, window - 1);
    end

    check_windows();
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++)
    if (picks[t] == 0) fail($sformatf("tenant %0d was never picked", t));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
