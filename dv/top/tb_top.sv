// Maceio-IPsec top-level testbench

`timescale 1ps / 1ps

module tb_top;
  import mcx_pkg::*;
  import tb_top_pkg::*;

  localparam int HALF_PERIOD = 1176;
  localparam real CLOCK_GHZ = 0.425;

  // FCS, preamble and inter-frame gap of a stream frame on the wire
  localparam int WIRE_OVERHEAD = 24;

  logic clk = 0;
  logic rst_n = 0;

  always #HALF_PERIOD clk = ~clk;
  always @(posedge clk) tb_top_pkg::cycle <= tb_top_pkg::cycle + 1;

  tb_top_stream_if host_in (.clk, .rst_n);
  tb_top_stream_if net_out (.clk, .rst_n);
  tb_top_stream_if net_in (.clk, .rst_n);
  tb_top_stream_if host_out (.clk, .rst_n);
  tb_top_axi_if axi (.clk, .rst_n);
  tb_top_lite_if lite (.clk, .rst_n);

  mcx_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_in_tdata  (host_in.tdata),
      .host_in_tkeep  (host_in.tkeep),
      .host_in_tlast  (host_in.tlast),
      .host_in_tuser  (host_in.tuser[HOST_IN_USER_W-1:0]),
      .host_in_tvalid (host_in.tvalid),
      .host_in_tready (host_in.tready),
      .net_out_tdata  (net_out.tdata),
      .net_out_tkeep  (net_out.tkeep),
      .net_out_tlast  (net_out.tlast),
      .net_out_tuser  (net_out.tuser[NET_OUT_USER_W-1:0]),
      .net_out_tvalid (net_out.tvalid),
      .net_out_tready (net_out.tready),
      .net_in_tdata   (net_in.tdata),
      .net_in_tkeep   (net_in.tkeep),
      .net_in_tlast   (net_in.tlast),
      .net_in_tuser   (net_in.tuser[NET_IN_USER_W-1:0]),
      .net_in_tvalid  (net_in.tvalid),
      .net_in_tready  (net_in.tready),
      .host_out_tdata (host_out.tdata),
      .host_out_tkeep (host_out.tkeep),
      .host_out_tlast (host_out.tlast),
      .host_out_tuser (host_out.tuser[HOST_OUT_USER_W-1:0]),
      .host_out_tvalid(host_out.tvalid),
      .host_out_tready(host_out.tready),
      .m_axi_awid     (axi.awid),
      .m_axi_awaddr   (axi.awaddr),
      .m_axi_awlen    (axi.awlen),
      .m_axi_awsize   (axi.awsize),
      .m_axi_awburst  (axi.awburst),
      .m_axi_awvalid  (axi.awvalid),
      .m_axi_awready  (axi.awready),
      .m_axi_wdata    (axi.wdata),
      .m_axi_wstrb    (axi.wstrb),
      .m_axi_wlast    (axi.wlast),
      .m_axi_wvalid   (axi.wvalid),
      .m_axi_wready   (axi.wready),
      .m_axi_bid      (axi.bid),
      .m_axi_bresp    (axi.bresp),
      .m_axi_bvalid   (axi.bvalid),
      .m_axi_bready   (axi.bready),
      .m_axi_arid     (axi.arid),
      .m_axi_araddr   (axi.araddr),
      .m_axi_arlen    (axi.arlen),
      .m_axi_arsize   (axi.arsize),
      .m_axi_arburst  (axi.arburst),
      .m_axi_arvalid  (axi.arvalid),
      .m_axi_arready  (axi.arready),
      .m_axi_rid      (axi.rid),
      .m_axi_rdata    (axi.rdata),
      .m_axi_rresp    (axi.rresp),
      .m_axi_rlast    (axi.rlast),
      .m_axi_rvalid   (axi.rvalid),
      .m_axi_rready   (axi.rready),
      .s_axil_awaddr  (lite.awaddr),
      .s_axil_awvalid (lite.awvalid),
      .s_axil_awready (lite.awready),
      .s_axil_wdata   (lite.wdata),
      .s_axil_wstrb   (lite.wstrb),
      .s_axil_wvalid  (lite.wvalid),
      .s_axil_wready  (lite.wready),
      .s_axil_bresp   (lite.bresp),
      .s_axil_bvalid  (lite.bvalid),
      .s_axil_bready  (lite.bready),
      .s_axil_araddr  (lite.araddr),
      .s_axil_arvalid (lite.arvalid),
      .s_axil_arready (lite.arready),
      .s_axil_rdata   (lite.rdata),
      .s_axil_rresp   (lite.rresp),
      .s_axil_rvalid  (lite.rvalid),
      .s_axil_rready  (lite.rready)
  );

  // Testbench parts
  scenario_c scenario;
  scoreboard_c board;
  ref_model_c model;
  ingress_driver_c host_dma;
  ingress_driver_c mac_rx;
  egress_monitor_c mac_tx;
  egress_monitor_c host_rx;
  host_memory_c memory;
  lite_master_c registers;
  command_driver_c driver;

  string test_name;
  int seed;
  longint max_cycles;
  bit enabled;
  bit traffic_started;
  int epoch;
  int reset_after;
  int commands_running;
  bit throughput_test;
  real offered_gbps;
  real target_gbps;
  int measure_start = -1;
  bit fairness_test;
  fairness_meter_c meter;
  int quantum;
  int lead_cycles;

  // Ports stay quiet in reset and closed until the engine is enabled
  logic rst_seen;
  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen) begin
      if (host_in.tready || net_in.tready || net_out.tvalid || host_out.tvalid)
        fail("a stream valid or ready output is high in reset");
      if (axi.awvalid || axi.wvalid || axi.arvalid || axi.bready || axi.rready)
        fail("an AXI4 valid or ready output is high in reset");
      if (lite.awready || lite.wready || lite.arready || lite.bvalid || lite.rvalid)
        fail("an AXI4-Lite valid or ready output is high in reset");
    end
    if (rst_n && !enabled && (host_in.tready || net_in.tready))
      fail("an ingress port is ready before CONTROL.ENABLE");
    if (rst_n && !traffic_started && (axi.arvalid || axi.awvalid))
      fail("the memory port issues a request before any doorbell or ENABLE");
  end

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    wait (tb_top_pkg::cycle >= max_cycles);
    fail($sformatf("watchdog: %0d cycles", max_cycles));
    finish();
  end

  task automatic finish();
    if (error_count == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, error_count);
    $finish;
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset the engine and every model with it
  task automatic reset_engine(int length);
    host_dma.abort = 1;
    mac_rx.abort = 1;
    @(posedge clk);
    rst_n <= 0;
    cycles(length);
    enabled = 0;
    traffic_started = 0;
    host_dma.queue.delete();
    mac_rx.queue.delete();
    host_dma.abort = 0;
    mac_rx.abort = 0;
    host_dma.idle();
    mac_rx.idle();
    board.reset();
    model.reset();
    rst_n <= 1;
  endtask

  task automatic wait_ready();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      registers.read_ok(REG_STATUS, status);
      polls++;
      if (!status[3]) cycles(16);
    end while (!status[3] && polls < 400);
    if (!status[3]) fail("STATUS.READY not set after reset");
    else $display("[%0d] engine ready", tb_top_pkg::cycle);
  endtask

  // Program rings and tenants, add the SAs of a phase, then enable
  task automatic bring_up(int phase);
    logic [31:0] id;
    int status;
    int expected;
    registers.read_ok(REG_ID, id);
    if (id != ID_VALUE) fail($sformatf("ID reads %h", id));
    wait_ready();
    epoch++;
    driver.setup(epoch, 1);
    traffic_started = 1;
    foreach (scenario.tenants[i]) begin
      if (scenario.tenants[i].phase != phase) continue;
      driver.tenant_set(scenario.tenants[i], status);
      expected = model.tenant_set(scenario.tenants[i]);
      if (status != expected)
        fail($sformatf("TENANT_SET %0d: status %0d, expected %0d", scenario.tenants[i].number,
                       status, expected));
    end
    foreach (scenario.sas[i]) begin
      sa_c sa = scenario.sas[i];
      if (sa.phase != phase) continue;
      driver.sa_add(sa, sa.tenant, status);
      expected = model.sa_add(sa, sa.tenant);
      if (status != expected)
        fail($sformatf("SA_ADD %0d: status %0d, expected %0d", sa.index, status, expected));
    end
    $display("[%0d] phase %0d configured: epoch %0d", tb_top_pkg::cycle, phase, epoch);
    enabled = 1;
    registers.write_ok(REG_CONTROL, 32'h3);
  endtask

  task automatic run_command(command_c command);
    int status;
    int expected;
    longint unsigned sent_before[2];
    if (command.kind == "OWNERSHIP_ADD") begin
      foreach (scenario.sas[i]) begin
        if (scenario.sas[i].index == command.sa && scenario.sas[i].phase == command.phase) begin
          driver.sa_add(scenario.sas[i], command.tenant, status);
          expected = model.in_range(command.tenant, command.sa) ? STATUS_BAD_CONFIG :
              STATUS_OWNERSHIP;
          break;
        end
      end
    end else if (command.kind == "OWNERSHIP_DELETE") begin
      driver.sa_delete(command.sa, command.tenant, status);
      expected = model.sa_delete(command.sa, command.tenant);
    end else begin
      // Issue the command only once every frame up to its own is in, on both ports
      for (int i = 0; i <= command.after_frame; i++)
        while (!scenario.frames[i].accepted) cycles(1);
      for (int dir = 0; dir < 2; dir++) sent_before[dir] = model.tenant_sent(command.tenant, dir);
      $display("[%0d] %s on SA %0d with %0d outbound and %0d inbound packets sent or pending",
               tb_top_pkg::cycle, command.kind, command.sa, sent_before[0], sent_before[1]);
      if (command.kind == "SA_UPDATE") begin
        sa_c update;
        foreach (scenario.sas[i])
          if (scenario.sas[i].index == command.sa && scenario.sas[i].phase == UPDATE_PHASE)
            update = scenario.sas[i];
        model.update_state[command.sa] = 1;
        driver.sa_update(update, command.tenant, status);
        expected = model.sa_update(update, command.tenant);
        model.update_state[command.sa] = 2;
      end else begin
        driver.sa_delete(command.sa, command.tenant, status);
        expected = model.sa_delete(command.sa, command.tenant);
      end
      check_drained_before(command, sent_before);
    end
    $display("[%0d] %s by tenant %0d on SA %0d: status %0d", tb_top_pkg::cycle, command.kind,
             command.tenant, command.sa, status);
    if (status != expected)
      fail($sformatf("%s: status %0d, expected %0d", command.kind, status, expected));
    commands_running--;
  endtask

  // Every packet admitted before a hitless command commits, with its statistics, before the
  // completion, so a STATS_READ issued after it counts at least those packets.
  task automatic check_drained_before(command_c command, longint unsigned sent_before[2]);
    int status;
    longint unsigned counters[14];
    for (int dir = 0; dir < 2; dir++) begin
      driver.stats_read(1, command.tenant, 0, dir, status, counters);
      $display("[%0d] after %s: tenant %0d dir %0d counts %0d sent, at least %0d expected",
               tb_top_pkg::cycle, command.kind, command.tenant, dir, counters[0], sent_before[dir]);
      if (status != STATUS_OK) fail($sformatf("STATS_READ tenant %0d: status %0d", command.tenant,
                                              status));
      else if (counters[0] < sent_before[dir])
        fail($sformatf("%s on SA %0d completed with %0d of %0d earlier packets of dir %0d committed",
                       command.kind, command.sa, counters[0], sent_before[dir], dir));
    end
  endtask

  function automatic bit drained();
    return host_dma.queue.size() == 0 && mac_rx.queue.size() == 0 && !host_dma.busy &&
        !mac_rx.busy && board.pending == 0;
  endfunction

  // Wait for every expected frame, then for STATUS.IDLE
  task automatic wait_drained(longint limit);
    longint start;
    logic [31:0] status;
    start = tb_top_pkg::cycle;
    while (!drained() && tb_top_pkg::cycle - start < limit) cycles(64);
    if (!drained()) begin
      fail($sformatf("%0d frames still expected after %0d cycles", board.pending, limit));
      return;
    end
    do begin
      registers.read_ok(REG_STATUS, status);
      if (!status[0]) cycles(64);
    end while (!status[0] && tb_top_pkg::cycle - start < limit);
    if (!status[0]) fail("STATUS.IDLE stays clear after the last frame");
  endtask

  task automatic push(frame_c frame);
    frame.pushed = 1;
    if (frame.port == PORT_HOST_IN) host_dma.queue.push_back(frame);
    else mac_rx.queue.push_back(frame);
  endtask

  // Send the frames of one phase in file order
  task automatic drive_phase(int phase, bit with_reset);
    int sent;
    sent = 0;
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.phase != phase || frame.pushed) continue;
      if (frame.hold == HOLD_DRAIN) begin
        wait_drained(200000);
        cycles(200);
      end
      if (frame.hold == HOLD_COMMANDS) begin
        while (commands_running > 0) cycles(8);
        $display("[%0d] commands done, frame %0d follows", tb_top_pkg::cycle, frame.number);
      end
      push(frame);
      sent++;
      foreach (scenario.commands[c]) begin
        if (scenario.commands[c].after_frame == frame.number && scenario.commands[c].phase == phase) begin
          commands_running++;
          fork
            automatic command_c command = scenario.commands[c];
            run_command(command);
          join_none
        end
      end
      if (with_reset && sent == reset_after) begin
        wait (host_dma.frames_done + mac_rx.frames_done >= reset_after / 2);
        cycles($urandom_range(40, 1));
        $display("[%0d] reset in mid-traffic: %0d frames in, %0d out, %0d expected", tb_top_pkg::cycle,
                 host_dma.frames_done + mac_rx.frames_done, board.matched, board.pending);
        reset_engine($urandom_range(8, 1));
        first_cycle_access();
        return;
      end
      while (host_dma.queue.size() + mac_rx.queue.size() > 64) cycles(8);
    end
  endtask

  // An access on every port in the first cycle after reset
  task automatic first_cycle_access();
    frame_c first;
    logic [31:0] read_data;
    foreach (scenario.frames[i]) begin
      if (scenario.frames[i].phase == 1 && scenario.frames[i].port == PORT_HOST_IN) begin
        first = scenario.frames[i];
        break;
      end
    end
    push(first);
    lite.awaddr <= REG_CTX_EPOCH;
    lite.awvalid <= 1;
    lite.wdata <= 32'h5a5a_0001;
    lite.wstrb <= 4'hf;
    lite.wvalid <= 1;
    lite.araddr <= REG_CTX_EPOCH;
    lite.arvalid <= 1;
    fork
      begin
        do @(posedge clk); while (!lite.awready);
        lite.awvalid <= 0;
      end
      begin
        do @(posedge clk); while (!lite.wready);
        lite.wvalid <= 0;
      end
      begin
        do @(posedge clk); while (!lite.arready);
        lite.arvalid <= 0;
        while (!lite.rvalid) @(posedge clk);
        read_data = lite.rdata;
      end
      begin
        do @(posedge clk); while (!lite.bvalid);
      end
    join
    $display("[%0d] first-cycle register write and read of CTX_EPOCH: read %h", tb_top_pkg::cycle,
             read_data);
    if (read_data != 32'h5a5a_0001)
      fail($sformatf("CTX_EPOCH read in the write's cycle returns %h, the write goes first", read_data));
  endtask

  // Compare counters, events and MSI with the model
  task automatic final_checks();
    int status;
    longint unsigned counters[14];
    longint unsigned value;
    longint unsigned sent[2];
    longint unsigned dropped[2];
    int expected_kinds[int];
    int seen_kinds[int];
    longint unsigned summary[int];

    board.report_pending();

    // Ingress counters per direction
    for (int dir = 0; dir < 2; dir++) begin
      for (int reason = 0; reason < INGRESS_REASONS; reason++) begin
        registers.read64((dir ? REG_INGRESS_COUNT_IN : REG_INGRESS_COUNT_OUT) + 8 * reason, value);
        if (value != model.ingress[dir][reason])
          fail($sformatf("ingress counter dir %0d %s: %0d, expected %0d", dir,
                         ingress_name(reason), value, model.ingress[dir][reason]));
      end
    end

    // Tenant counters, and accepted = sent + dropped on the engine's own numbers
    sent = '{0, 0};
    dropped = '{0, 0};
    foreach (model.tenants[tenant]) begin
      for (int dir = 0; dir < 2; dir++) begin
        driver.stats_read(1, tenant, 0, dir, status, counters);
        if (status != STATUS_OK) fail($sformatf("STATS_READ tenant %0d: status %0d", tenant, status));
        foreach (counters[i]) begin
          if (counters[i] != model.tenant_counter(tenant, dir, i))
            fail($sformatf("tenant %0d dir %0d counter %0d: %0d, expected %0d", tenant, dir, i,
                           counters[i], model.tenant_counter(tenant, dir, i)));
          if (i == 0) sent[dir] += counters[i];
          else if (i > 1) dropped[dir] += counters[i];
        end
      end
    end
    for (int dir = 0; dir < 2; dir++) begin
      if (sent[dir] + dropped[dir] != model.accepted[dir])
        fail($sformatf("dir %0d: engine counts %0d sent and %0d dropped for %0d accepted", dir,
                       sent[dir], dropped[dir], model.accepted[dir]));
      $display("accounting dir %0d: %0d accepted, %0d sent, %0d dropped", dir, model.accepted[dir],
               sent[dir], dropped[dir]);
    end

    // Per-SA counters
    foreach (model.sas[index]) begin
      sa_c sa = model.sas[index];
      if (!sa.installed) continue;
      driver.stats_read(0, sa.tenant, index, 0, status, counters);
      if (status != STATUS_OK) fail($sformatf("STATS_READ SA %0d: status %0d", index, status));
      foreach (counters[i])
        if (counters[i] != model.sa_counter(sa, i))
          fail($sformatf("SA %0d counter %0d: %0d, expected %0d", index, i, counters[i],
                         model.sa_counter(sa, i)));
    end

    // Events, with drop summaries compared as totals per tenant
    cycles(1500);
    driver.collect_events();
    foreach (model.events[i]) begin
      event_c item = model.events[i];
      bit found = 0;
      foreach (driver.events[j]) begin
        event_c seen = driver.events[j];
        if (seen.kind == item.kind && seen.tenant == item.tenant && seen.sa == item.sa &&
            (item.kind != EVT_NULL_SA || (seen.proto == item.proto && seen.src_port == item.src_port &&
             seen.dst_port == item.dst_port && seen.src == item.src && seen.dst == item.dst))) begin
          found = 1;
          driver.events.delete(j);
          break;
        end
      end
      if (!found) fail($sformatf("missing event: %s", item.text()));
    end
    foreach (driver.events[j]) begin
      event_c seen = driver.events[j];
      if (seen.kind == EVT_DROP_SUMMARY) begin
        if (!summary.exists(seen.tenant)) summary[seen.tenant] = 0;
        summary[seen.tenant] += seen.count;
      end else begin
        fail($sformatf("unexpected event: %s", seen.text()));
      end
    end
    foreach (model.tenants[tenant]) begin
      longint unsigned total;
      total = summary.exists(tenant) ? summary[tenant] : 0;
      if (total != model.tenant_drops(tenant, 0) && total != model.tenant_drops(tenant, 1))
        fail($sformatf("tenant %0d: drop summaries count %0d, expected %0d", tenant, total,
                       model.tenant_drops(tenant, 0)));
    end
    if (model.events.size() > 0 || summary.size() > 0) begin
      if (memory.msi_count == 0) fail("events were written but no MSI followed");
      else if (memory.msi_last_cycle < memory.last_event_write_cycle)
        fail("the last event record has no MSI after it");
    end
    $display("events: %0d expected, MSI writes %0d", model.events.size(), memory.msi_count);
  endtask

  // Latency from first input beat to first output beat
  task automatic report_latency();
    frame_c frame;
    longint latency;
    foreach (scenario.frames[i]) if (scenario.frames[i].hold) frame = scenario.frames[i];
    if (mac_tx.first_beat_cycles.size() < 2) begin
      fail("the measured packet did not leave");
      return;
    end
    latency = mac_tx.first_beat_cycles[1] - frame.first_offer;
    $display("latency 1500 B outbound: %0d cycles from the first input beat offered (%0d from accepted)",
             latency, mac_tx.first_beat_cycles[1] - frame.first_accept);
    if (latency > 96) fail($sformatf("first-beat latency %0d cycles exceeds 96", latency));
  endtask

  // Rate of each direction over its measured frames
  task automatic report_throughput();
    egress_monitor_c monitors[2];
    ingress_driver_c drivers[2];
    monitors[0] = mac_tx;
    monitors[1] = host_rx;
    for (int dir = 0; dir < 2; dir++) begin
      egress_monitor_c monitor = monitors[dir];
      string name;
      real gbps;
      real offered;
      name = dir ? "inbound" : "outbound";
      if (monitor.wire_bytes.size() == 0) continue;
      if (monitor.measured_frames < 10 || monitor.measure_last <= monitor.measure_first) begin
        fail($sformatf("%s: %0d frames measured, too few", name, monitor.measured_frames));
        continue;
      end
      gbps = real'(monitor.measured_bytes) * 8.0 * CLOCK_GHZ /
          real'(monitor.measure_last - monitor.measure_first);
      offered = offered_rate(dir ? PORT_NET_IN : PORT_HOST_IN);
      $display("throughput %s: %0.2f Gb/s over %0d frames and %0d cycles (offered %0.2f Gb/s, target %0.1f Gb/s)",
               name, gbps, monitor.measured_frames, monitor.measure_last - monitor.measure_first,
               offered, target_gbps);
      if (gbps < target_gbps)
        fail($sformatf("%s throughput %0.2f Gb/s is below the target of %0.1f Gb/s", name, gbps,
                       target_gbps));
    end
  endtask

  // Rate at which a port accepted the measured frames, from the first to the last tlast
  function automatic real offered_rate(int port);
    longint bytes;
    longint first;
    longint last;
    bytes = 0;
    first = -1;
    last = -1;
    for (int i = measure_start; i < scenario.frames.size(); i++) begin
      frame_c frame = scenario.frames[i];
      if (frame.port != port) continue;
      if (first < 0) first = frame.last_accept;
      else bytes += frame.data.size() + WIRE_OVERHEAD;
      last = frame.last_accept;
    end
    return last > first ? real'(bytes) * 8.0 * CLOCK_GHZ / real'(last - first) : 0.0;
  endfunction

  // Warm up every SA, drain, then send the measured frames at the offered rate
  task automatic drive_throughput();
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.hold == HOLD_DRAIN) begin
        wait_drained(400000);
        $display("[%0d] warm-up drained, measuring from frame %0d", tb_top_pkg::cycle, i);
        mac_tx.start_measure();
        host_rx.start_measure();
        measure_start = i;
      end
      if (measure_start >= 0) begin
        if (frame.port == PORT_HOST_IN) mac_tx.wire_bytes[i] = frame.data.size() + WIRE_OVERHEAD;
        else host_rx.wire_bytes[i] = frame.data.size() + WIRE_OVERHEAD;
      end
      push(frame);
    end
  endtask

  // Warm up every SA, then offer the weighted backlog and meter network egress
  task automatic drive_fairness();
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.hold == HOLD_DRAIN) begin
        wait_drained(400000);
        measure_start = i;
        host_dma.unmodelled = 1;
        mac_tx.meter = meter;
        meter.window_start = tb_top_pkg::cycle + lead_cycles;
        $display("[%0d] warm-up drained, %0d frames offered from frame %0d, windows from cycle %0d",
                 tb_top_pkg::cycle, scenario.frames.size() - i, i, meter.window_start);
      end
      if (measure_start >= 0) begin
        sa_c sa = model.sas[frame.sa];
        meter.tenant_of_spi[sa.spi] = frame.tenant;
        meter.length_of_spi[sa.spi] = frame.expected.size();
        meter.last_seq[sa.spi] = 1;
      end
      push(frame);
    end

    // Sample the frames inside the engine while the windows run
    fork
      while (tb_top_pkg::cycle < meter.window_start + meter.windows * meter.WINDOW_CYCLES) begin
        meter.sample(tb_top_pkg::cycle, host_dma.accepted_by_tenant);
        cycles(16);
      end
    join_none

    // Report each window as it closes
    for (int window = 1; window <= meter.windows; window++) begin
      while (tb_top_pkg::cycle < meter.window_start + window * meter.WINDOW_CYCLES) cycles(256);
      $display("[%0d] fairness window %0d closed, %0d of %0d frames offered", tb_top_pkg::cycle,
               window - 1, host_dma.frames_done, scenario.frames.size());
    end
    if (host_dma.queue.size() == 0)
      fail("the offered frames ran out before the last window closed");
  endtask

  // Ingress, egress and tenant counts agree once the engine is idle
  task automatic fairness_checks();
    int status;
    longint unsigned counters[14];
    longint unsigned value;
    longint unsigned frames_in;
    longint unsigned accepted;
    longint unsigned sent;
    frames_in = 0;
    for (int reason = 0; reason < INGRESS_REASONS; reason++) begin
      registers.read64(REG_INGRESS_COUNT_OUT + 8 * reason, value);
      frames_in += value;
      if (reason == 0) accepted = value;
      if (value != 0) $display("ingress %s: %0d frames", ingress_name(reason), value);
      if (value != 0 && reason != 0 && reason != INGRESS_BUF_FULL)
        fail($sformatf("ingress counter %s: %0d, expected 0", ingress_name(reason), value));
    end
    if (frames_in != scenario.frames.size())
      fail($sformatf("ingress counters hold %0d frames, %0d were sent", frames_in,
                     scenario.frames.size()));
    sent = 0;
    foreach (meter.weights[tenant]) begin
      longint unsigned seen;
      seen = 1 + (meter.frames_seen.exists(tenant) ? meter.frames_seen[tenant] : 0);
      driver.stats_read(1, tenant, 0, DIR_OUT, status, counters);
      if (status != STATUS_OK) fail($sformatf("STATS_READ tenant %0d: status %0d", tenant, status));
      if (counters[0] != seen)
        fail($sformatf("tenant %0d counts %0d sent, %0d left on net_out", tenant, counters[0], seen));
      for (int i = 2; i < 14; i++)
        if (counters[i] != 0)
          fail($sformatf("tenant %0d drop counter %0d: %0d, expected 0", tenant, i, counters[i]));
      sent += counters[0];
    end
    $display("accounting: %0d frames in, %0d accepted, %0d sent", frames_in, accepted, sent);
    if (sent != accepted) fail($sformatf("%0d frames accepted but %0d sent", accepted, sent));
  endtask

  // Test sequence
  initial begin
    string python;
    string case_name;
    string path;
    int code;
    int latency_min;
    int latency_max;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_outbound";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom_range(1 << 20, 1);
    if (!$value$plusargs("python=%s", python)) python = "python3";
    if (!$value$plusargs("case=%s", case_name)) case_name = test_name;
    process::self().srandom(seed);

    scenario = new();
    board = new();
    model = new(board);
    host_dma = new(host_in, model, PORT_HOST_IN);
    mac_rx = new(net_in, model, PORT_NET_IN);
    mac_tx = new(net_out, board, PORT_NET_OUT);
    host_rx = new(host_out, board, PORT_HOST_OUT);
    memory = new(axi);
    registers = new(lite);
    driver = new(memory, registers);

    // Generate the scenario's frames and results
    path = $sformatf("dv/tests/cases/top/%s_%0d.txt", case_name, seed);
    code = $system($sformatf("%s dv/top/gen_traffic.py --scenario %s --seed %0d --out %s", python,
                             test_name, seed, path));
    if (code != 0) begin
      fail($sformatf("traffic generator exit %0d", code));
      finish();
    end
    if (!scenario.load(path)) finish();
    $display("[%0d] %s: %0d frames, %0d SAs", tb_top_pkg::cycle, test_name, scenario.frames.size(),
             scenario.sas.size());

    // Behavioral models
    if ($value$plusargs("mem_latency_min=%d", latency_min)) memory.latency_min = latency_min;
    if ($value$plusargs("mem_latency_max=%d", latency_max)) memory.latency_max = latency_max;
    if (!$value$plusargs("egress_stall=%d", mac_tx.stall_percent)) mac_tx.stall_percent = 0;
    if (!$value$plusargs("host_stall=%d", host_rx.stall_percent)) host_rx.stall_percent = 0;
    if (!$value$plusargs("ingress_gaps=%d", host_dma.gap_percent)) host_dma.gap_percent = 0;
    throughput_test = test_name.substr(0, 9) == "throughput";
    fairness_test = test_name == "fairness_weights";
    if (!$value$plusargs("offered_gbps=%f", offered_gbps)) offered_gbps = 100.0;
    if (!$value$plusargs("target_gbps=%f", target_gbps)) target_gbps = 100.0;
    if (fairness_test) begin
      int windows;
      real egress_gbps;
      if (!$value$plusargs("quantum=%d", quantum)) quantum = 1024;
      if (!$value$plusargs("windows=%d", windows)) windows = 2;
      if (!$value$plusargs("lead_cycles=%d", lead_cycles)) lead_cycles = 32768;
      meter = new(windows);
      if ($value$plusargs("egress_gbps=%f", egress_gbps))
        mac_tx.bytes_per_cycle = egress_gbps / 8.0 / CLOCK_GHZ;
      foreach (scenario.tenants[i])
        meter.weights[scenario.tenants[i].number] = scenario.tenants[i].weight;
      host_dma.bytes_per_cycle = offered_gbps / 8.0 / CLOCK_GHZ;
    end else if (throughput_test) begin
      host_dma.bytes_per_cycle = offered_gbps / 8.0 / CLOCK_GHZ;
      mac_rx.bytes_per_cycle = offered_gbps / 8.0 / CLOCK_GHZ;
    end else begin
      mac_rx.bytes_per_cycle = test_name == "latency_1500" ? 0.0 : 100.0e9 / 8.0 / 425.0e6;
    end
    registers.idle();
    host_dma.idle();
    mac_rx.idle();
    fork
      host_dma.run();
      mac_rx.run();
      mac_tx.run();
      host_rx.run();
      memory.run();
    join_none

    // Reset and configure
    epoch = $urandom_range(1000, 1);
    cycles(4);
    rst_n <= 1;
    @(posedge clk);
    reset_engine(16);
    if (fairness_test) begin
      logic [31:0] readback;
      wait_ready();
      registers.write_ok(REG_DRR_QUANTUM, quantum);
      registers.read_ok(REG_DRR_QUANTUM, readback);
      if (readback != quantum) fail($sformatf("DRR_QUANTUM reads %0d, %0d written", readback, quantum));
      $display("[%0d] DRR_QUANTUM %0d bytes", tb_top_pkg::cycle, quantum);
    end
    bring_up(0);

    if (test_name == "reset_mid_traffic") begin
      reset_after = 0;
      foreach (scenario.frames[i]) if (scenario.frames[i].phase == 0) reset_after++;
      reset_after = reset_after / 2;
      drive_phase(0, 1);
      bring_up(1);
      drive_phase(1, 0);
      $display("[%0d] %0d frames lost at reset", tb_top_pkg::cycle, board.lost_at_reset);
    end else if (fairness_test) begin
      drive_fairness();
    end else if (throughput_test) begin
      drive_throughput();
    end else begin
      drive_phase(0, 0);
    end

    wait_drained(test_name == "lengths" || test_name == "mixed" ? 2_000_000 : 500_000);
    $display("[%0d] traffic done: %0d frames matched", tb_top_pkg::cycle, board.matched);
    model.summary();
    if (test_name == "latency_1500") report_latency();
    if (throughput_test) report_throughput();
    if (fairness_test) begin
      meter.report(quantum);
      fairness_checks();
    end else begin
      final_checks();
    end
    finish();
  end
endmodule
