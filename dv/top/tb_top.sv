// Maceio-IPsec top-level testbench

`timescale 1ps / 1ps

module tb_top;
  import mcx_pkg::*;
  import tb_top_pkg::*;
  import tb_top_cover_pkg::coverage;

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
  longint unsigned loose_accepted[2];
  bit event_order;
  bit coalescing_set;
  int coal_count = 8;
  int coal_timer = 512;
  int first_after_consume = -1;
  longint unsigned lost_at_consume;
  localparam int MSI_SLACK = 64;
  localparam int opcodes_on_sa[3] = '{OP_SA_UPDATE, OP_SA_DELETE, OP_STATS_READ};

  // Isolation limits and rate window lead
  localparam real ISOLATION_LOSS_PERCENT = 2.0;
  localparam int ISOLATION_P99_RISE = 256;
  localparam int ISOLATION_LEAD = 2000;
  int frame_phase[int];
  int phase_fills[int];
  real carried[string][int];
  longint p99[string][int];
  bit isolation_test;
  bit stepped_test;

  // Two-way fairness, write-backs and resets with frames open
  fairness_meter_c meter_in;
  bit two_way;
  int writebacks;
  int phase_writebacks[int];
  int out_of_reset;

  // Fates of the frames of the sized two-way fairness test, found at the egress ports
  localparam int FINGERPRINT_INPUT = 62;
  localparam int FINGERPRINT_ESP = 98;
  localparam int FINGERPRINT_BYTES = 16;
  localparam int HEAD_BYTES = 128;
  localparam longint INBOUND_KEY = 65536;
  bit watch_refusals;
  string case_path;
  logic [127:0] keystream[longint];
  int fate_order[$];
  int fate_next[longint];
  int fate_stop[longint];
  longint spi_sa[longint unsigned];
  bit refused[int];
  longint left_at[int];
  int egress_beat[2];
  int egress_index[2] = '{-1, -1};
  byte unsigned egress_head[2][HEAD_BYTES];

  // Count context write-backs
  always @(posedge clk)
    if (rst_n && driver != null && axi.awvalid && axi.awready && axi.awlen > 0 &&
        axi.awaddr >= driver.ctx_base)
      writebacks++;

  // Egress offers nothing in the first cycle after reset
  always @(posedge clk) begin
    out_of_reset <= rst_n ? out_of_reset + 1 : 0;
    if (rst_n && out_of_reset < 2 && (net_out.tvalid || host_out.tvalid))
      fail("an egress tvalid is high in the first cycle after reset");
  end

  // A control output must be known and low in reset
  function automatic void check_quiet(string name, logic value);
    if ($isunknown(value)) fail($sformatf("%s is %b in reset", name, value));
    else if (value) fail($sformatf("%s is high in reset", name));
  endfunction

  // Ports stay quiet in reset and closed until the engine is enabled
  logic rst_seen;
  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen) begin
      check_quiet("host_in_tready", host_in.tready);
      check_quiet("net_out_tvalid", net_out.tvalid);
      check_quiet("net_in_tready", net_in.tready);
      check_quiet("host_out_tvalid", host_out.tvalid);
      check_quiet("m_axi_awvalid", axi.awvalid);
      check_quiet("m_axi_wvalid", axi.wvalid);
      check_quiet("m_axi_bready", axi.bready);
      check_quiet("m_axi_arvalid", axi.arvalid);
      check_quiet("m_axi_rready", axi.rready);
      check_quiet("s_axil_awready", lite.awready);
      check_quiet("s_axil_wready", lite.wready);
      check_quiet("s_axil_bvalid", lite.bvalid);
      check_quiet("s_axil_arready", lite.arready);
      check_quiet("s_axil_rvalid", lite.rvalid);
    end
    if (rst_n && !enabled && (host_in.tready || net_in.tready))
      fail("an ingress port is ready before CONTROL.ENABLE");
    if (rst_n && !traffic_started && (axi.arvalid || axi.awvalid))
      fail("the memory port issues a request before any doorbell or ENABLE");
  end

  // Track open frames for cover points
  logic [3:0] frame_open;
  logic net_out_gap;
  logic net_out_held;
  logic rst_n_before;
  always @(posedge clk) begin
    rst_n_before <= rst_n;
    if (!rst_n) begin
      if (rst_n_before)
        for (int port = 0; port < 4; port++)
          if (frame_open[port]) coverage.sample_reset_open(port);
      frame_open <= '0;
      net_out_gap <= 0;
      net_out_held <= 0;
    end else begin
      if (host_in.tvalid && host_in.tready)
        frame_open[PORT_HOST_IN] <= !host_in.tlast;
      if (net_in.tvalid && net_in.tready)
        frame_open[PORT_NET_IN] <= !net_in.tlast;
      if (host_out.tvalid && host_out.tready)
        frame_open[PORT_HOST_OUT] <= !host_out.tlast;
      if (net_out.tvalid && net_out.tready) begin
        frame_open[PORT_NET_OUT] <= !net_out.tlast;
        if (net_out.tlast) begin
          coverage.sample_net_out_frame(net_out_gap, net_out_held);
          net_out_gap <= 0;
          net_out_held <= 0;
        end
      end else if (frame_open[PORT_NET_OUT] || net_out.tvalid) begin
        if (!net_out.tvalid) net_out_gap <= 1;
        else net_out_held <= 1;
      end
    end
  end

  // MAC client FIFO on network egress
  // It starts a frame on the wire once it holds MAC_START_BYTES of it or its tlast, then sends at
  // the line rate. A byte that the wire needs before it has arrived is an underrun.
  localparam real LINE_BYTES_PER_CYCLE = 100.0e9 / 8.0 / 425.0e6;
  localparam int MAC_START_BYTES = 5000;

  typedef struct {
    int     received;
    bit     complete;
    bit     started;
    bit     cut_through;
    real    sent;
    real    least_margin;
    int     underrun_cycles;
    longint first_cycle;
    longint start_cycle;
    longint last_cycle;
  } mac_frame_t;

  bit mac_fifo_test;
  int mac_start_bytes = MAC_START_BYTES;
  mac_frame_t mac_fifo[$];
  real mac_gap;
  int mac_frames;
  int mac_cut_frames;
  int mac_underruns;
  real mac_least_margin = 1.0e9;

  always @(posedge clk) begin
    if (!rst_n || !mac_fifo_test) begin
      mac_fifo.delete();
      mac_gap = 0.0;
    end else begin
      real budget;

      // Take the beat into the FIFO
      if (net_out.tvalid && net_out.tready) begin
        if (net_out.tuser[6])
          mac_fifo.push_back('{received: 0, complete: 0, started: 0, cut_through: 0, sent: 0.0,
                               least_margin: 1.0e9, underrun_cycles: 0,
                               first_cycle: tb_top_pkg::cycle, start_cycle: 0, last_cycle: 0});
        if (mac_fifo.size() > 0) begin
          mac_fifo[$].received += $countones(net_out.tkeep);
          if (net_out.tlast) begin
            mac_fifo[$].complete = 1;
            mac_fifo[$].last_cycle = tb_top_pkg::cycle;
          end
        end
      end

      // Send one cycle of the line rate, the gap between frames first
      budget = LINE_BYTES_PER_CYCLE;
      while (budget > 0.0 && mac_fifo.size() > 0) begin
        real step;
        if (mac_gap > 0.0) begin
          step = mac_gap < budget ? mac_gap : budget;
          mac_gap -= step;
          budget -= step;
          continue;
        end
        if (!mac_fifo[0].started) begin
          if (!mac_fifo[0].complete && mac_fifo[0].received < mac_start_bytes) break;
          mac_fifo[0].started = 1;
          mac_fifo[0].cut_through = !mac_fifo[0].complete;
          mac_fifo[0].start_cycle = tb_top_pkg::cycle;
        end
        if (mac_fifo[0].complete) begin
          step = real'(mac_fifo[0].received) - mac_fifo[0].sent;
          if (step > budget) step = budget;
          mac_fifo[0].sent += step;
          budget -= step;
          if (mac_fifo[0].sent >= real'(mac_fifo[0].received)) begin
            mac_frames++;
            if (mac_fifo[0].cut_through) begin
              mac_cut_frames++;
              $display("[%0d] MAC FIFO: %0d-byte frame cut through, started %0d and ended %0d cycles after its first beat, least margin %0.1f bytes, %0d cycles of underrun",
                       tb_top_pkg::cycle, mac_fifo[0].received,
                       mac_fifo[0].start_cycle - mac_fifo[0].first_cycle,
                       mac_fifo[0].last_cycle - mac_fifo[0].first_cycle, mac_fifo[0].least_margin,
                       mac_fifo[0].underrun_cycles);
              if (mac_fifo[0].least_margin < mac_least_margin)
                mac_least_margin = mac_fifo[0].least_margin;
            end
            void'(mac_fifo.pop_front());
            mac_gap = WIRE_OVERHEAD;
          end
          continue;
        end
        if (real'(mac_fifo[0].received) - mac_fifo[0].sent - budget < mac_fifo[0].least_margin)
          mac_fifo[0].least_margin = real'(mac_fifo[0].received) - mac_fifo[0].sent - budget;
        if (mac_fifo[0].sent + budget > real'(mac_fifo[0].received)) begin
          mac_underruns++;
          mac_fifo[0].underrun_cycles++;
          if (mac_underruns <= 8)
            fail($sformatf("MAC FIFO underrun: byte %0d of a frame is due on the wire with %0d received",
                           int'(mac_fifo[0].sent + budget), mac_fifo[0].received));
          mac_fifo[0].sent = real'(mac_fifo[0].received);
        end else begin
          mac_fifo[0].sent += budget;
        end
        budget = 0.0;
      end
    end
  end

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    wait (tb_top_pkg::cycle >= max_cycles);
    fail($sformatf("watchdog: %0d cycles", max_cycles));
    finish();
  end

  task automatic finish();
    string cover_path;
    if ($value$plusargs("cover_out=%s", cover_path)) coverage.write(cover_path);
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
    if (coalescing_set) begin
      registers.write_ok(REG_EVT_COAL_COUNT, coal_count);
      registers.write_ok(REG_EVT_COAL_TIMER, coal_timer);
    end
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
    end else if (command.kind == "FLUSH") begin
      run_flush(command, status, expected);
    end else begin
      // Issue the command only once every frame up to its own is in, on both ports
      for (int i = 0; i <= command.after_frame; i++)
        while (!scenario.frames[i].accepted) cycles(1);
      for (int dir = 0; dir < 2; dir++) sent_before[dir] = model.tenant_sent(command.tenant, dir);
      $display("[%0d] %s on SA %0d with %0d outbound and %0d inbound packets sent or pending",
               tb_top_pkg::cycle, command.kind, command.sa, sent_before[0], sent_before[1]);
      wait_lanes(command);
      count_inside(command);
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

  // Count the SA's packets inside the engine and its lanes when its command is issued
  // The outbound SA must hold three lanes. The inbound SA sends five packets beside the ten
  // outbound ones on six lanes, so its command need only meet one of its jobs in a lane.
  localparam int COMMAND_LANES = 3;

  // Hold a rekey or delete back, for a bounded time, until its SA's jobs are in enough lanes.
  // Lanes that run the outbound SA's long packets can keep the inbound SA queued when its last
  // frame is in, and count_inside then fails the run.
  localparam int COMMAND_LANE_WAIT = 4000;

  task automatic wait_lanes(command_c command);
    sa_c sa;
    string name;
    int needed;
    if (!(test_name inside {"rekey_three_lanes", "delete_inflight"})) return;
    sa = model.sas[command.sa];
    name = lane_sa_name(sa.dir, sa.spi);
    needed = sa.dir == DIR_OUT ? COMMAND_LANES : 1;
    for (int wait_cycles = 0; wait_cycles < COMMAND_LANE_WAIT; wait_cycles++) begin
      if (lanes_holding.exists(name) && lanes_holding[name] >= needed) return;
      cycles(1);
    end
  endtask

  function automatic void count_inside(command_c command);
    sa_c sa;
    int held;
    int lanes;
    int needed;
    sa = model.sas[command.sa];
    needed = sa.dir == DIR_OUT ? COMMAND_LANES : 1;
    held = 0;
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (!frame.accepted || frame.expected.size() == 0 || board.first_beat.exists(i)) continue;
      if (sa.dir == DIR_OUT ? frame.port == PORT_HOST_IN && frame.sa == sa.index :
          frame.port == PORT_NET_IN && frame.spi == sa.spi && frame.tenant == sa.tenant)
        held++;
    end
    lanes = lanes_holding.exists(lane_sa_name(sa.dir, sa.spi)) ?
        lanes_holding[lane_sa_name(sa.dir, sa.spi)] : 0;
    $display("[%0d] %s: %0d packets of SA %0d inside the engine, jobs of it in %0d lanes",
             tb_top_pkg::cycle, command.kind, held, command.sa, lanes);
    if (test_name == "inbound_commands_lanes" && held < 3)
      fail($sformatf("%s on SA %0d issued with %0d of its packets inside, expected at least 3",
                     command.kind, command.sa, held));
    if (test_name inside {"rekey_three_lanes", "delete_inflight"} && lanes < needed)
      fail($sformatf("%s on SA %0d issued with jobs of the SA in %0d lanes, expected at least %0d",
                     command.kind, command.sa, lanes, needed));
  endfunction

  // Flush once the tenant's first packets have left, then lift its rate limit
  task automatic run_flush(command_c command, output int status, output int expected);
    int set_status;
    for (int i = 0; i <= command.after_frame; i++)
      while (!scenario.frames[i].accepted) cycles(1);
    while (board.pending > 0) cycles(16);
    cycles(500);
    $display("[%0d] FLUSH of tenant %0d with %0d outbound and %0d inbound packets sent",
             tb_top_pkg::cycle, command.tenant, model.tenant_sent(command.tenant, DIR_OUT),
             model.tenant_sent(command.tenant, DIR_IN));
    driver.flush(command.tenant, status);
    expected = STATUS_OK;
    foreach (scenario.tenants[i]) begin
      tenant_c tenant = scenario.tenants[i];
      if (tenant.number != command.tenant || tenant.phase != UPDATE_PHASE) continue;
      driver.tenant_set(tenant, set_status);
      $display("[%0d] TENANT_SET of tenant %0d after FLUSH: status %0d", tb_top_pkg::cycle,
               tenant.number, set_status);
      if (set_status != model.tenant_set(tenant))
        fail($sformatf("TENANT_SET after FLUSH: status %0d", set_status));
    end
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
      $display("  %0d frames not yet offered on host ingress, %0d on network ingress",
               host_dma.queue.size(), mac_rx.queue.size());
      board.show_waiting(16);
      return;
    end
    do begin
      registers.read_ok(REG_STATUS, status);
      if (!status[0]) cycles(64);
    end while (!status[0] && tb_top_pkg::cycle - start < limit);
    if (!status[0]) fail("STATUS.IDLE stays clear after the last frame");
  endtask

  // Every memory transaction finishes once the engine is idle
  localparam int MEMORY_QUIET_CYCLES = 20000;

  task automatic check_memory_quiet();
    longint start;
    start = tb_top_pkg::cycle;
    while (memory.busy() && tb_top_pkg::cycle - start < MEMORY_QUIET_CYCLES) cycles(16);
    if (memory.busy())
      fail($sformatf("host memory still holds %s %0d cycles after the checks", memory.outstanding(),
                     MEMORY_QUIET_CYCLES));
    else
      $display("[%0d] host memory quiet", tb_top_pkg::cycle);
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
      if (frame.hold == HOLD_QUIET || frame.hold == HOLD_CONSUME) begin
        wait_drained(200000);
        cycles(2 * coal_timer + 500);
        $display("[%0d] quiet, frame %0d follows", tb_top_pkg::cycle, frame.number);
        if (frame.hold == HOLD_CONSUME) consume_full_ring();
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
        while (host_dma.frames_done + mac_rx.frames_done < reset_after / 2) @(posedge clk);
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
  // Expect loose counters from egress
  function automatic longint unsigned loose_counter(int tenant, int dir, int index);
    if (index > 1) return 0;
    if (dir == DIR_IN) begin
      if (!board.loose_frames_in.exists(tenant)) return 0;
      return index == 0 ? board.loose_frames_in[tenant] : board.loose_bytes_in[tenant];
    end
    if (!board.loose_frames.exists(tenant)) return 0;
    return index == 0 ? board.loose_frames[tenant] : board.loose_bytes[tenant];
  endfunction

  task automatic final_checks();
    int status;
    longint unsigned counters[14];
    longint unsigned value;
    longint unsigned sent[2];
    longint unsigned dropped[2];

    board.report_pending();

    // Check ingress counters per direction
    // A loose tenant's frames split between OK and BUF_FULL in a way only the engine knows.
    for (int dir = 0; dir < 2; dir++) begin
      longint unsigned counts[INGRESS_REASONS];
      longint unsigned expected;
      for (int reason = 0; reason < INGRESS_REASONS; reason++)
        registers.read64((dir ? REG_INGRESS_COUNT_IN : REG_INGRESS_COUNT_OUT) + 8 * reason,
                         counts[reason]);
      loose_accepted[dir] = counts[INGRESS_OK] - model.ingress[dir][INGRESS_OK];
      if (counts[INGRESS_OK] < model.ingress[dir][INGRESS_OK] ||
          loose_accepted[dir] > model.loose_count[dir]) begin
        fail($sformatf("ingress dir %0d accepted %0d frames, expected %0d and at most %0d loose", dir,
                       counts[INGRESS_OK], model.ingress[dir][INGRESS_OK], model.loose_count[dir]));
        loose_accepted[dir] = 0;
      end
      repeat (model.loose_count[dir] - loose_accepted[dir])
        coverage.sample_ingress(dir, INGRESS_BUF_FULL);
      repeat (loose_accepted[dir]) coverage.sample_ingress(dir, INGRESS_OK);
      for (int reason = 0; reason < INGRESS_REASONS; reason++) begin
        expected = model.ingress[dir][reason];
        if (reason == INGRESS_OK) expected += loose_accepted[dir];
        if (reason == INGRESS_BUF_FULL) expected += model.loose_count[dir] - loose_accepted[dir];
        if (counts[reason] != expected)
          fail($sformatf("ingress counter dir %0d %s: %0d, expected %0d", dir,
                         ingress_name(reason), counts[reason], expected));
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
          longint unsigned expected;
          expected = model.loose_tenant.exists(tenant) ? loose_counter(tenant, dir, i) :
              model.tenant_counter(tenant, dir, i);
          if (counters[i] != expected)
            fail($sformatf("tenant %0d dir %0d counter %0d: %0d, expected %0d", tenant, dir, i,
                           counters[i], expected));
          if (i == 0) sent[dir] += counters[i];
          else if (i > 1) dropped[dir] += counters[i];
        end
      end
    end
    for (int dir = 0; dir < 2; dir++) begin
      if (sent[dir] + dropped[dir] != model.accepted[dir] + loose_accepted[dir])
        fail($sformatf("dir %0d: engine counts %0d sent and %0d dropped for %0d accepted", dir,
                       sent[dir], dropped[dir], model.accepted[dir] + loose_accepted[dir]));
      $display("accounting dir %0d: %0d accepted, %0d sent, %0d dropped", dir,
               model.accepted[dir] + loose_accepted[dir], sent[dir], dropped[dir]);
    end

    // Per-SA counters
    foreach (model.sas[index]) begin
      sa_c sa = model.sas[index];
      if (!sa.installed) continue;
      driver.stats_read(0, sa.tenant, index, 0, status, counters);
      if (status != STATUS_OK) fail($sformatf("STATS_READ SA %0d: status %0d", index, status));
      foreach (counters[i]) begin
        longint unsigned expected;
        expected = model.sa_counter(sa, i);
        if (board.loose_length.exists(sa.spi)) begin
          longint unsigned frames;
          frames = board.loose_by_spi.exists(sa.spi) ? board.loose_by_spi[sa.spi] : 0;
          expected = i == 0 ? frames : 0;
          if (i == 1 && board.loose_sa_bytes.exists(sa.spi)) expected = board.loose_sa_bytes[sa.spi];
        end
        if (counters[i] != expected)
          fail($sformatf("SA %0d counter %0d: %0d, expected %0d", index, i, counters[i], expected));
      end
    end

    if (event_order) check_events_in_order();
    else check_events();
  endtask

  // Events, with drop summaries compared as totals per tenant
  task automatic check_events();
    longint unsigned summary[int];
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
        if (seen.reason == DROP_UNKNOWN_SPI)
          fail($sformatf("drop summary names UNKNOWN_SPI, which raises no event: %s", seen.text()));
      end else begin
        fail($sformatf("unexpected event: %s", seen.text()));
      end
    end
    foreach (model.tenants[tenant]) begin
      longint unsigned total;
      total = summary.exists(tenant) ? summary[tenant] : 0;
      if (total != model.tenant_drops(tenant, 0))
        fail($sformatf("tenant %0d: drop summaries count %0d, expected %0d without %0d UNKNOWN_SPI drops",
                       tenant, total, model.tenant_drops(tenant, 0),
                       model.tenant_drops(tenant, 1) - model.tenant_drops(tenant, 0)));
    end
    if (model.events.size() > 0 || summary.size() > 0) begin
      if (memory.msi_count == 0) fail("events were written but no MSI followed");
      else if (memory.msi_last_cycle < memory.last_event_write_cycle)
        fail("the last event record has no MSI after it");
    end
    $display("events: %0d expected, MSI writes %0d", model.events.size(), memory.msi_count);
  endtask

  // Records of the ring in slot order, with the refused ones before the record of their slot
  function automatic void ring_records(ref event_c records[$]);
    int next;
    next = 0;
    records.delete();
    foreach (driver.events[j]) begin
      while (next < memory.evt_lost.size() && memory.evt_lost[next].slot <= driver.events[j].slot)
        records.push_back(memory.evt_lost[next++]);
      records.push_back(driver.events[j]);
    end
    while (next < memory.evt_lost.size()) records.push_back(memory.evt_lost[next++]);
  endfunction

  // Check events in model order
  // A record whose write was refused is matched like any other, and counts as lost.
  task automatic check_events_in_order();
    event_c expected_by_key[string][$];
    event_c seen_by_key[string][$];
    event_c summaries[int][$];
    event_c ring[$];
    event_c missing[$];
    longint unsigned lost_reported;
    longint unsigned lost_expected;
    logic [31:0] lost_register;
    int written;
    int refused;
    cycles(coal_timer + 1500);
    driver.collect_events();
    ring_records(ring);
    lost_reported = 0;
    lost_expected = 0;
    written = 0;
    refused = 0;
    foreach (model.events[i]) expected_by_key[model.events[i].key()].push_back(model.events[i]);
    foreach (ring[j]) begin
      event_c seen = ring[j];
      if (seen.failed) refused++;
      if (seen.kind == EVT_DROP_SUMMARY) begin
        summaries[seen.tenant].push_back(seen);
        if (seen.failed) lost_expected++;
      end else if (seen.kind == EVT_EVENTS_LOST) begin
        $display("events lost record in slot %0d: %0d events", seen.slot, seen.count);
        lost_reported += seen.count;
      end else begin
        seen_by_key[seen.key()].push_back(seen);
        if (!seen.failed) written++;
      end
    end

    // Match records per key
    foreach (seen_by_key[key]) begin
      event_c seen[$];
      seen = seen_by_key[key];
      if (!expected_by_key.exists(key))
        foreach (seen[j]) fail($sformatf("unexpected event: %s", seen[j].text()));
    end
    foreach (expected_by_key[key]) begin
      event_c expected[$];
      event_c seen[$];
      int next;
      next = 0;
      expected = expected_by_key[key];
      if (seen_by_key.exists(key)) seen = seen_by_key[key];
      foreach (expected[i]) begin
        if (next < seen.size() && seen[next].same(expected[i])) begin
          if (seen[next].failed) lost_expected++;
          next++;
        end else begin
          lost_expected++;
          missing.push_back(expected[i]);
        end
      end
      for (int j = next; j < seen.size(); j++)
        fail($sformatf("%s: event out of order or unexpected: %s", key, seen[j].text()));
    end
    check_losses(missing, refused);
    registers.read_ok(REG_EVENTS_LOST, lost_register);
    $display("events: %0d raised, %0d written, %0d refused, %0d lost, %0d reported lost, EVENTS_LOST %0d",
             model.events.size(), written, refused, lost_expected, lost_reported, lost_register);
    if (lost_reported != lost_expected || lost_register != lost_expected)
      fail($sformatf("%0d events lost, but %0d reported lost and EVENTS_LOST reads %0d",
                     lost_expected, lost_reported, lost_register));
    if (first_after_consume >= 0) begin
      if (first_after_consume >= driver.events.size())
        fail("no record was written after the driver emptied the full ring");
      else if (driver.events[first_after_consume].kind != EVT_EVENTS_LOST ||
               driver.events[first_after_consume].count != lost_at_consume)
        fail($sformatf("first record after the full ring: %s, expected EVENTS_LOST of %0d",
                       driver.events[first_after_consume].text(), lost_at_consume));
    end

    // Check drop summaries
    foreach (model.tenants[tenant]) begin
      longint unsigned total;
      int position;
      total = 0;
      position = 0;
      if (summaries.exists(tenant)) begin
        event_c records[$];
        records = summaries[tenant];
        foreach (records[k]) begin
          event_c item = records[k];
          $display("drop summary tenant %0d: %s, count %0d", tenant, drop_name(item.reason),
                   item.count);
          total += item.count;
          if (item.reason == DROP_UNKNOWN_SPI)
            fail($sformatf("tenant %0d: drop summary names UNKNOWN_SPI, which raises no event", tenant));
          if (!classified_only(tenant)) continue;
          if (position >= model.drop_log[tenant].size() ||
              item.reason != model.drop_log[tenant][position])
            fail($sformatf("tenant %0d: drop summary %0d names %s, expected drop %0d to be first",
                           tenant, k, drop_name(item.reason), position));
          if (coal_count > 0 && item.count > coal_count)
            fail($sformatf("tenant %0d: drop summary of %0d drops, count limit %0d", tenant,
                           item.count, coal_count));
          position += item.count;
        end
      end
      if (total != model.tenant_drops(tenant, 0))
        fail($sformatf("tenant %0d: drop summaries count %0d, expected %0d without %0d UNKNOWN_SPI drops",
                       tenant, total, model.tenant_drops(tenant, 0),
                       model.tenant_drops(tenant, 1) - model.tenant_drops(tenant, 0)));
    end
    $display("MSI writes %0d, coalescing count %0d timer %0d", memory.msi_count, coal_count,
             coal_timer);
    memory.check_coalescing(coal_count, coal_timer, MSI_SLACK);
  endtask

  // An event may leave no record only if the ring was full when it occurred or, for NULL_SA,
  // if its queue of four could have been full. The engine's event time is bounded by the frame's
  // first beat and by the model's time plus the commit latency.
  localparam int EVENT_EARLY = 64;
  localparam int EVENT_LATE = 20000;
  localparam int NULL_SA_QUEUE = 4;

  function automatic void check_losses(event_c missing[$], int refused);
    int on_full_ring;
    int on_full_queue;
    on_full_ring = 0;
    on_full_queue = 0;
    foreach (missing[i]) begin
      event_c item = missing[i];
      if (memory.ring_full_within(item.first_at - EVENT_EARLY, item.raised_at + EVENT_LATE))
        on_full_ring++;
      else if (item.kind == EVT_NULL_SA && null_queue_full(item, missing))
        on_full_queue++;
      else
        fail($sformatf("event lost with room in the ring: %s, raised at cycle %0d", item.text(),
                       item.raised_at));
    end
    $display("events lost: %0d refused, %0d on a full ring, %0d possibly on a full NULL_SA queue, %0d rings full",
             refused, on_full_ring, on_full_queue,
             memory.evt_full_from.size() + (memory.evt_full_since >= 0));
  endfunction

  // Bound the NULL_SA queue when the event occurred
  // Every NULL_SA frame enters at host ingress and its event is raised in frame order, so the
  // queue can hold only events of earlier frames that were neither written nor lost by then.
  function automatic bit null_queue_full(event_c item, event_c missing[$]);
    int waiting;
    waiting = 0;
    foreach (model.events[i])
      if (model.events[i].kind == EVT_NULL_SA && model.events[i].first_at < item.first_at) waiting++;
    waiting -= memory.null_issued_before(item.first_at);
    foreach (missing[i])
      if (missing[i].kind == EVT_NULL_SA && missing[i].first_at < item.first_at) waiting--;
    return waiting >= NULL_SA_QUEUE;
  endfunction

  // Drops at classification keep arrival order, later ones only per SA
  function automatic bit classified_only(int tenant);
    int reasons[$];
    if (!model.drop_dirs.exists(tenant) || model.drop_dirs[tenant] == 2'b11) return 0;
    reasons = model.drop_log[tenant];
    foreach (reasons[i]) if (!(reasons[i] inside {DROP_POLICY, DROP_DEFAULT})) return 0;
    return 1;
  endfunction

  // Check the full ring, then empty it
  task automatic consume_full_ring();
    logic [31:0] produced;
    logic [31:0] lost;
    int size;
    size = 1 << driver.evt_log2;
    registers.read_ok(REG_EVT_PROD, produced);
    registers.read_ok(REG_EVENTS_LOST, lost);
    $display("[%0d] event ring: EVT_PROD %0d, EVT_CONS %0d, EVENTS_LOST %0d, %0d events raised",
             tb_top_pkg::cycle, produced, driver.evt_cons, lost, model.events.size());
    if ((produced - driver.evt_cons) % (2 * size) != size)
      fail($sformatf("event ring holds %0d records, expected it full at %0d",
                     (produced - driver.evt_cons) % (2 * size), size));
    lost_at_consume = model.events.size() > size ? model.events.size() - size : 0;
    if (lost != lost_at_consume)
      fail($sformatf("EVENTS_LOST reads %0d, expected %0d", lost, lost_at_consume));
    driver.collect_events();
    first_after_consume = driver.events.size();
  endtask

  // Start SAs near their last number
  task automatic apply_seq_starts();
    int status;
    bit flushed[int];
    foreach (scenario.seq_starts[index]) begin
      int tenant;
      tenant = model.sas[index].tenant;
      if (flushed.exists(tenant)) continue;
      driver.flush(tenant, status);
      flushed[tenant] = 1;
      if (status != STATUS_OK) fail($sformatf("FLUSH tenant %0d: status %0d", tenant, status));
    end
    foreach (scenario.seq_starts[index]) begin
      driver.set_seq_lease(index, scenario.seq_starts[index]);
      model.sas[index].next_seq = scenario.seq_starts[index];
      board.last_out_seq[model.sas[index].spi] = (scenario.seq_starts[index] - 1) & 'hffff_ffff;
      $display("[%0d] SA %0d starts at sequence number %0d", tb_top_pkg::cycle, index,
               scenario.seq_starts[index]);
    end
  endtask

  // Check statuses of failing commands
  task automatic command_checks();
    byte unsigned record[128];
    sa_c inbound;
    sa_c outbound;
    tenant_c own;
    tenant_c other;
    tenant_c changed;
    int free_index;
    foreach (scenario.sas[i]) begin
      if (scenario.sas[i].dir == DIR_IN && inbound == null) inbound = scenario.sas[i];
      if (scenario.sas[i].dir == DIR_OUT && outbound == null) outbound = scenario.sas[i];
    end
    own = model.tenants[inbound.tenant];
    foreach (model.tenants[number]) if (number != own.number) other = model.tenants[number];
    free_index = own.sa_base + own.sa_count - 1;

    // Send opcodes without an SA
    record = '{default: 0};
    issue_command("NOP", record);
    record[CMD_OFF_OPCODE] = 8'h17;
    issue_command("unknown opcode", record);
    record = '{default: 0};
    record[CMD_OFF_OPCODE] = OP_FLUSH;
    record[CMD_OFF_TENANT] = other.number;
    issue_command("FLUSH of an idle tenant", record);
    record[CMD_OFF_TENANT] = TENANTS;
    issue_command("FLUSH of tenant 64", record);

    // Fail SA_ADD at each check
    driver.sa_record(inbound, own.number, record);
    record[CMD_OFF_TENANT] = TENANTS;
    issue_command("SA_ADD by tenant 64", record);
    driver.sa_record(inbound, own.number, record);
    driver.put_bytes(record, CMD_OFF_SA, other.sa_base, 2);
    issue_command("SA_ADD outside the range", record);
    driver.sa_record(outbound, outbound.tenant, record);
    driver.put_bytes(record, CMD_OFF_SA, inbound.index, 2);
    record[CMD_OFF_TENANT] = other.number;
    issue_command("SA_ADD on another tenant's SA", record);
    driver.sa_record(inbound, own.number, record);
    driver.put_bytes(record, CMD_OFF_SA, free_index, 2);
    driver.put_bytes(record, CMD_OFF_WINDOW, WINDOW_MIN / 2, 2);
    issue_command("SA_ADD with a window of 16", record);
    driver.sa_record(inbound, own.number, record);
    driver.put_bytes(record, CMD_OFF_SA, free_index, 2);
    driver.put_bytes(record, CMD_OFF_SPI, 255, 4);
    issue_command("SA_ADD with SPI 255", record);
    driver.sa_record(inbound, own.number, record);
    driver.put_bytes(record, CMD_OFF_SA, free_index, 2);
    record[CMD_OFF_SUITE_MODE] |= 8'hc;
    issue_command("SA_ADD with mode 3", record);
    driver.sa_record(inbound, own.number, record);
    driver.put_bytes(record, CMD_OFF_SA, free_index, 2);
    record[CMD_OFF_SUITE_MODE] |= 8'h20;
    issue_command("SA_ADD with suite and mode bit 5", record);
    driver.sa_record(inbound, own.number, record);
    driver.put_bytes(record, CMD_OFF_SA, free_index, 2);
    record[CMD_OFF_SUITE_MODE] = 8'h10 | record[CMD_OFF_SUITE_MODE] | 8'h1;
    issue_command("SA_ADD of ChaCha20-Poly1305 with suite bit 0", record);
    driver.sa_record(inbound, own.number, record);
    issue_command("SA_ADD on a valid SA", record);
    driver.sa_record(inbound, own.number, record);
    driver.put_bytes(record, CMD_OFF_SA, free_index, 2);
    issue_command("SA_ADD of an SPI the tenant holds", record);

    // Name missing and foreign SAs
    foreach (opcodes_on_sa[k]) begin
      string name;
      name = opcodes_on_sa[k] == OP_SA_UPDATE ? "SA_UPDATE" :
          opcodes_on_sa[k] == OP_SA_DELETE ? "SA_DELETE" : "STATS_READ";
      driver.sa_record(inbound, own.number, record);
      record[CMD_OFF_OPCODE] = opcodes_on_sa[k];
      driver.put_bytes(record, CMD_OFF_SA, free_index, 2);
      issue_command({name, " of an empty index"}, record);
      driver.put_bytes(record, CMD_OFF_SA, other.sa_base, 2);
      issue_command({name, " outside the range"}, record);
      record[CMD_OFF_TENANT] = TENANTS;
      issue_command({name, " by tenant 64"}, record);
    end

    // Spoil one TENANT_SET field each
    changed = new();
    changed.number = own.number;
    for (int field = 0; field < 6; field++) begin
      changed.weight = field == 0 ? 0 : own.weight;
      changed.default_action = field == 1 ? 3 : own.default_action;
      changed.mshr_cap = field == 2 ? 0 : field == 3 ? MSHRS + 1 : own.mshr_cap;
      changed.sa_base = field == 4 ? SA_COUNT - 8 : own.sa_base;
      changed.sa_count = own.sa_count;
      changed.buf_min = field == 5 ? PAGES : own.buf_min;
      changed.buf_quota = field == 5 ? PAGES : own.buf_quota;
      changed.occupancy_cap = own.occupancy_cap;
      driver.tenant_record(changed, record);
      issue_command($sformatf("TENANT_SET with field %0d out of range", field), record);
    end
  endtask

  task automatic issue_command(string name, byte unsigned record[128]);
    int status;
    int expected;
    expected = model.command_status(record);
    driver.submit_status(record, status);
    $display("[%0d] %s: status %0d, expected %0d", tb_top_pkg::cycle, name, status, expected);
    if (status != expected) fail($sformatf("%s: status %0d, expected %0d", name, status, expected));
  endtask

  // First-beat latency of a 1,500-byte packet on the idle engine
  localparam int LATENCY_TARGET = 96;
  localparam int LATENCY_PHASES = 16;
  localparam int LATENCY_LONG_GAP = 32;

  // Start every measured frame on its own phase of the cycle count
  // Every other frame starts within 32 cycles of STATUS.IDLE and the rest 64 to 511 cycles after
  // it, so the engine is measured both just after it went idle and long after.
  task automatic drive_latency();
    int residues[$];
    int measured;
    for (int phase = 0; phase < LATENCY_PHASES; phase++) residues.push_back(phase);
    measured = 0;
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.hold == HOLD_DRAIN) begin
        int gap;

        // Draw a new order of the phases for every round
        if (measured % LATENCY_PHASES == 0) residues.shuffle();

        // Catch the last beat in its own cycle, then confirm STATUS.IDLE
        for (int waited = 0; waited < 200000 && !drained(); waited++) @(posedge clk);
        wait_drained(200000);

        // Wait for the drawn phase and a random number of whole periods
        gap = (residues[measured % LATENCY_PHASES] + LATENCY_PHASES
               - int'(tb_top_pkg::cycle % LATENCY_PHASES)) % LATENCY_PHASES;
        gap += LATENCY_PHASES * (measured % 2 == 0 ? $urandom_range(1, 0)
                                                   : $urandom_range(LATENCY_LONG_GAP - 1, 4));
        cycles(gap);
        measured++;
      end
      push(frame);
    end
  endtask

  // Check every measured frame against the target
  task automatic report_latency();
    frame_c previous;
    longint worst;
    longint best;
    int measured;
    bit phase_seen[int];
    int frames_at[longint];
    worst = -1;
    best = -1;
    measured = 0;
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      longint latency;
      longint idle;
      if (frame.hold != HOLD_DRAIN) begin
        previous = frame;
        continue;
      end
      if (!board.first_beat.exists(frame.number)) begin
        fail($sformatf("latency frame %0d did not leave as expected", frame.number));
        previous = frame;
        continue;
      end
      latency = board.first_beat[frame.number] - frame.first_offer;
      idle = board.last_beat.exists(previous.number) ?
          frame.first_offer - board.last_beat[previous.number] : -1;
      phase_seen[frame.first_offer % LATENCY_PHASES] = 1;
      $display("latency 1500 B outbound: frame %0d, %0d cycles after the last beat of frame %0d, phase %0d: %0d cycles from the first input beat offered (%0d from accepted)",
               frame.number, idle, previous.number, frame.first_offer % LATENCY_PHASES, latency,
               board.first_beat[frame.number] - frame.first_accept);
      if (!frames_at.exists(latency)) frames_at[latency] = 0;
      frames_at[latency]++;
      if (latency > worst) worst = latency;
      if (best < 0 || latency < best) best = latency;
      measured++;
      previous = frame;
    end

    if (measured == 0) begin
      fail("no measured packet left the engine");
      return;
    end
    foreach (frames_at[latency])
      $display("latency 1500 B outbound: %0d of %0d frames at %0d cycles", frames_at[latency], measured,
               latency);
    $display("latency 1500 B outbound: worst %0d cycles, best %0d, spread %0d over %0d frames and %0d of %0d phases, target %0d",
             worst, best, worst - best, measured, phase_seen.num(), LATENCY_PHASES,
             LATENCY_TARGET);
    if (phase_seen.num() < LATENCY_PHASES)
      fail($sformatf("first beats fell on %0d of %0d phases", phase_seen.num(), LATENCY_PHASES));
    if (worst > LATENCY_TARGET)
      fail($sformatf("first-beat latency %0d cycles exceeds %0d", worst, LATENCY_TARGET));
  endtask

  // A frame of the start size or longer must have left cut-through, or the FIFO check proved nothing
  task automatic report_mac_fifo();
    longint start;
    start = tb_top_pkg::cycle;
    while (mac_fifo.size() > 0 && tb_top_pkg::cycle - start < 20000) cycles(16);
    $display("MAC FIFO: %0d frames sent, %0d cut-through from %0d bytes, least margin %0.1f bytes, %0d cycles of underrun",
             mac_frames, mac_cut_frames, mac_start_bytes, mac_cut_frames > 0 ? mac_least_margin : 0.0,
             mac_underruns);
    if (mac_cut_frames == 0) fail("no frame left network egress cut-through, so the FIFO check did not run");
    if (mac_fifo.size() > 0) fail($sformatf("%0d frames left in the MAC FIFO", mac_fifo.size()));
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
    if (watch_refusals) begin
      prepare_fates();
      fork
        watch_egress();
      join_none
    end
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.hold == HOLD_DRAIN) begin
        wait_drained(400000);
        measure_start = i;
        host_dma.unmodelled = 1;
        mac_tx.meter = meter;
        meter.window_start = tb_top_pkg::cycle + lead_cycles;
        if (two_way) begin
          mac_rx.unmodelled = 1;
          host_rx.meter = meter_in;
          meter_in.window_start = meter.window_start;
        end
        $display("[%0d] warm-up drained, %0d frames offered from frame %0d, windows from cycle %0d",
                 tb_top_pkg::cycle, scenario.frames.size() - i, i, meter.window_start);
      end
      if (measure_start >= 0 && frame.port == PORT_HOST_IN) begin
        sa_c sa = model.sas[frame.sa];
        meter.tenant_of_spi[sa.spi] = frame.tenant;
        meter.length_of_spi[sa.spi] = frame.expected.size();
        meter.last_seq[sa.spi] = 1;
      end
      if (measure_start >= 0 && frame.port == PORT_NET_IN) begin
        int index;
        index = model.spi_table[spi_key(frame.tenant, frame.spi)];
        meter_in.tenant_of_sa[index] = frame.tenant;
        meter_in.length_of_sa[index] = frame.expected.size();
        meter_in.esp_length_of_sa[index] = frame.data.size();
      end
      push(frame);
    end

    // Sample the frames inside the engine while the windows run
    fork
      while (tb_top_pkg::cycle < meter.window_start + meter.windows * meter.WINDOW_CYCLES) begin
        meter.sample(tb_top_pkg::cycle, host_dma.accepted_by_tenant);
        if (two_way) meter_in.sample(tb_top_pkg::cycle, mac_rx.accepted_by_tenant);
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
    if (two_way && mac_rx.queue.size() == 0)
      fail("the offered inbound frames ran out before the last window closed");

    // Offer no frame after the last window, to keep the run within its time limit
    if (two_way) begin
      while (host_dma.queue.size() > 1) void'(host_dma.queue.pop_back());
      while (mac_rx.queue.size() > 1) void'(mac_rx.queue.pop_back());
    end
  endtask

  // Drive baseline, then thrashing phase
  int isolation_phase_now = -1;

  task automatic drive_isolation();
    int phase;
    real rate;
    phase = -1;
    rate = offered_gbps / 8.0 / CLOCK_GHZ;
    mac_rx.bytes_per_cycle = rate;
    prepare_loose();
    find_baseline_tenants();
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.hold == HOLD_DRAIN || frame.hold == HOLD_PHASE) begin
        wait_drained(400000);
        if (phase >= 0) report_isolation_phase(phase);
        phase++;
        isolation_phase_now = phase;
        phase_fills[phase] = thrasher_fills();
        phase_writebacks[phase] = writebacks;
        host_dma.bytes_per_cycle = rate * port_load(i, PORT_HOST_IN);
        mac_rx.bytes_per_cycle = rate * port_load(i, PORT_NET_IN);
        $display("[%0d] %s phase from frame %0d: host ingress at %0.1f Gb/s, network ingress at %0.1f Gb/s",
                 tb_top_pkg::cycle, phase ? "thrashing" : "baseline", i,
                 host_dma.bytes_per_cycle * 8.0 * CLOCK_GHZ, mac_rx.bytes_per_cycle * 8.0 * CLOCK_GHZ);
      end
      if (phase >= 0) frame_phase[i] = phase;
      push(frame);
    end
    wait_drained(400000);
    isolation_phase_now = -1;
    report_isolation_phase(phase);
    phase_fills[phase + 1] = thrasher_fills();
    phase_writebacks[phase + 1] = writebacks;
    if (test_name == "isolation_lease_queue") report_lease_queue();
  endtask

  // Context fill reads of the thrashing tenants' records
  function automatic int thrasher_fills();
    int fills;
    fills = 0;
    foreach (model.sas[index])
      if (model.loose_tenant.exists(model.sas[index].tenant) && memory.fill_reads.exists(index))
        fills += memory.fill_reads[index];
    return fills;
  endfunction

  // Wire bytes of a phase on one port over those of its well-behaved tenants
  function automatic real port_load(int start, int port);
    longint all_bytes;
    longint good_bytes;
    all_bytes = 0;
    good_bytes = 0;
    for (int i = start; i < scenario.frames.size(); i++) begin
      frame_c frame = scenario.frames[i];
      if (i > start && (frame.hold == HOLD_DRAIN || frame.hold == HOLD_PHASE)) break;
      if (frame.port != port) continue;
      all_bytes += frame.data.size() + WIRE_OVERHEAD;
      if (measured_tenant(frame.tenant)) good_bytes += frame.data.size() + WIRE_OVERHEAD;
    end
    return good_bytes > 0 ? real'(all_bytes) / real'(good_bytes) : 1.0;
  endfunction

  // Name the frames of loose tenants for the scoreboard
  function automatic void prepare_loose();
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (!model.loose_tenant.exists(frame.tenant)) continue;
      if (frame.port == PORT_HOST_IN) begin
        sa_c sa = model.sas[frame.sa];
        board.loose_length[sa.spi] = frame.expected.size();
        board.loose_tenant[sa.spi] = frame.tenant;
      end else begin
        int index;
        byte_q_t frames[$];
        index = model.spi_table[spi_key(frame.tenant, frame.spi)];

        // Append through a copy, because Verilator writes a push_back on an associative array
        // element as a call on a constant
        if (board.loose_in.exists(index)) frames = board.loose_in[index];
        frames.push_back(frame.expected);
        board.loose_in[index] = frames;
        board.loose_in_spi[index] = frame.spi;
        board.loose_length[frame.spi] = frame.expected.size();
        board.loose_tenant[frame.spi] = frame.tenant;
      end
    end
  endfunction

  // Report one isolation phase
  function automatic void report_isolation_phase(int phase);
    longint first;
    longint last;
    first = -1;
    last = -1;
    foreach (frame_phase[i]) begin
      if (frame_phase[i] != phase) continue;
      if (first < 0) first = scenario.frames[i].first_offer;
      if (scenario.frames[i].first_offer > last) last = scenario.frames[i].first_offer;
    end
    first += ISOLATION_LEAD;
    foreach (model.tenants[tenant]) begin
      if (!measured_tenant(tenant)) continue;
      for (int dir = 0; dir < 2; dir++) begin
        longint latencies[$];
        longint bytes;
        string key;
        bytes = 0;
        foreach (frame_phase[i]) begin
          frame_c frame = scenario.frames[i];
          if (frame_phase[i] != phase || frame.tenant != tenant ||
              (frame.port == PORT_NET_IN) != dir || !board.first_beat.exists(i))
            continue;
          latencies.push_back(board.first_beat[i] - frame.first_offer);
          if (board.last_beat[i] >= first && board.last_beat[i] < last) bytes += board.out_bytes[i];
        end
        key = $sformatf("%0d/%0d", tenant, dir);
        latencies.sort();
        carried[key][phase] = real'(bytes) / real'(last - first);
        p99[key][phase] = percentile_99(latencies);
        $display("isolation %s tenant %0d %s: %0d frames, %0.3f bytes/cycle (%0.2f Gb/s), p99 latency %0d cycles, largest %0d",
                 phase ? "thrashing" : "baseline", tenant, dir ? "inbound" : "outbound",
                 latencies.size(), carried[key][phase], carried[key][phase] * 8.0 * CLOCK_GHZ,
                 p99[key][phase], latencies.size() > 0 ? latencies[$] : 0);
      end
    end
  endfunction

  function automatic longint percentile_99(const ref longint sorted[$]);
    return sorted.size() > 0 ? sorted[(sorted.size() * 99 + 99) / 100 - 1] : 0;
  endfunction

  // Compare the phases
  function automatic void report_isolation();
    real worst_loss;
    longint worst_rise;
    worst_loss = 0.0;
    worst_rise = 0;
    $display("isolation: tenant dir | baseline Gb/s | thrashing Gb/s | loss %% | baseline p99 | thrashing p99 | rise");
    foreach (carried[key]) begin
      real loss;
      longint rise;
      if (!carried[key].exists(1)) begin
        fail($sformatf("isolation %s: no thrashing phase measured", key));
        continue;
      end
      loss = carried[key][0] > 0.0 ? 100.0 * (carried[key][0] - carried[key][1]) / carried[key][0] :
          100.0;
      rise = p99[key][1] - p99[key][0];
      $display("isolation: %s | %0.2f | %0.2f | %0.2f | %0d | %0d | %0d", key,
               carried[key][0] * 8.0 * CLOCK_GHZ, carried[key][1] * 8.0 * CLOCK_GHZ, loss,
               p99[key][0], p99[key][1], rise);
      if (loss > worst_loss) worst_loss = loss;
      if (rise > worst_rise) worst_rise = rise;
      if (loss > ISOLATION_LOSS_PERCENT)
        fail($sformatf("isolation %s: throughput falls by %0.2f %%, limit %0.1f %%", key, loss,
                       ISOLATION_LOSS_PERCENT));
      if (rise > ISOLATION_P99_RISE)
        fail($sformatf("isolation %s: p99 latency rises by %0d cycles, limit %0d", key, rise,
                       ISOLATION_P99_RISE));
    end
    // Require one fill per thrashing packet
    if (test_name != "isolation_lease_end") begin
      int fills;
      int frames;
      int stored;
      fills = phase_fills[2] - phase_fills[1];
      stored = phase_writebacks[2] - phase_writebacks[1];
      frames = 0;
      foreach (board.loose_frames[tenant]) frames += board.loose_frames[tenant];
      foreach (board.loose_frames_in[tenant]) frames += board.loose_frames_in[tenant];
      $display("isolation: thrashing tenants carried %0d frames with %0d fills of their own records and %0d write-backs in their phase",
               frames, fills, stored);
      if (fills < frames)
        fail($sformatf("%0d thrashing frames left with only %0d fills, so some hit the cache",
                       frames, fills));
      if (frames == 0) fail("no frame of a thrashing tenant left the engine");
      if (test_name.substr(0, 19) == "isolation_miss_storm" && stored == 0)
        fail("no dirty victim was written back in the storm phase");
    end
    $display("isolation: largest loss %0.2f %%, largest p99 rise %0d cycles", worst_loss, worst_rise);
  endfunction

  // Isolation beside slow lease writes and overflow lines
  localparam int OVERFLOW_LATENCY_LIMIT = 10000;
  bit baseline_tenant[int];

  // Note the tenants that send in the baseline phase
  function automatic void find_baseline_tenants();
    int phase;
    phase = -1;
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.hold == HOLD_DRAIN || frame.hold == HOLD_PHASE) phase++;
      if (phase == 0) baseline_tenant[frame.tenant] = 1;
    end
  endfunction

  function automatic bit measured_tenant(int tenant);
    return baseline_tenant.exists(tenant) && !model.loose_tenant.exists(tenant);
  endfunction

  // Slow write responses for traffic, and answer them quickly again for the readback
  function automatic void slow_writes(bit traffic);
    int latency;
    if (!traffic) begin
      memory.write_latency_min = 2;
      memory.write_latency_max = 30;
      return;
    end
    if ($value$plusargs("mem_write_latency_min=%d", latency)) memory.write_latency_min = latency;
    if ($value$plusargs("mem_write_latency_max=%d", latency)) memory.write_latency_max = latency;
    $display("[%0d] host memory answers reads in %0d to %0d cycles and writes in %0d to %0d",
             tb_top_pkg::cycle, memory.latency_min, memory.latency_max, memory.write_latency_min,
             memory.write_latency_max);
  endfunction

  // The leased SA must have reached the end of its lease while the renewal was unanswered
  function automatic void report_lease_end();
    int frames;
    frames = 0;
    foreach (board.loose_frames[tenant]) frames += board.loose_frames[tenant];
    $display("lease end: %0d of %0d frames of the leased SA left, %0d within %0d numbers of an acknowledged lease end while a renewal was unanswered, closest %0d short of the last number",
             frames, model.loose_count[DIR_OUT], lease_near_end, LEASE_END_MARGIN, lease_closest);
    if (frames == 0) fail("no frame of the leased SA left the engine");
    if (lease_near_end == 0)
      fail("the leased SA never came near its lease end while a renewal was unanswered");
  endfunction

  // Lease write queue kept full by a thrasher
  localparam int LEASE_QUEUE_DEPTH = 16;
  localparam int LEASE_BEAT_OFFSET = CTX_OFF_SEQ_LEASE - CTX_OFF_SEQ_LEASE % 64;
  localparam logic [63:0] LEASE_STROBES = 64'hff << (CTX_OFF_SEQ_LEASE % 64);
  int write_ids[$];
  int write_sas[$];
  bit write_first_beat = 1;
  int write_lease_sa;
  int response_sas[64][$];
  int lease_writes_open;
  int lease_writes_peak;
  int renewals_written;
  longint lease_phase_cycles;
  longint lease_open_cycles[int];

  // Count lease writes at the memory port from their data to their response
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ids.delete();
      write_sas.delete();
      foreach (response_sas[id]) response_sas[id].delete();
      write_first_beat = 1;
      lease_writes_open = 0;
    end else begin
      // Note each one-beat write to the lease beat of a record
      if (axi.awvalid && axi.awready) begin
        write_ids.push_back(axi.awid);
        if (driver != null && axi.awlen == 0 && memory.record_of(axi.awaddr) >= 0 &&
            axi.awaddr % CTX_RECORD_BYTES == LEASE_BEAT_OFFSET)
          write_sas.push_back(memory.record_of(axi.awaddr));
        else write_sas.push_back(-1);
      end

      // Keep it as a lease write when its strobes cover the lease alone
      if (axi.wvalid && axi.wready && write_ids.size() > 0) begin
        if (!write_first_beat || axi.wstrb != LEASE_STROBES) write_lease_sa = -1;
        else write_lease_sa = write_sas[0];
        write_first_beat = axi.wlast;
        if (axi.wlast) begin
          response_sas[write_ids[0]].push_back(write_lease_sa);
          if (write_lease_sa >= 0) lease_writes_open++;
          if (write_lease_sa >= 0 && isolation_phase_now == 1 && model.sas.exists(write_lease_sa) &&
              measured_tenant(model.sas[write_lease_sa].tenant))
            renewals_written++;
          void'(write_ids.pop_front());
          void'(write_sas.pop_front());
        end
      end

      // Close it at its response
      if (axi.bvalid && axi.bready && response_sas[axi.bid].size() > 0)
        if (response_sas[axi.bid].pop_front() >= 0) lease_writes_open--;

      // Measure the thrashing phase while its frames are offered
      if (isolation_phase_now == 1 && host_dma.queue.size() > 0) begin
        lease_phase_cycles++;
        lease_open_cycles[lease_writes_open] = lease_open_cycles.exists(lease_writes_open) ?
            lease_open_cycles[lease_writes_open] + 1 : 1;
        if (lease_writes_open > lease_writes_peak) lease_writes_peak = lease_writes_open;
      end
    end
  end

  // The thrasher must have held the lease write queue full
  function automatic void report_lease_queue();
    string counts;
    counts = "";
    foreach (lease_open_cycles[open])
      counts = {counts, $sformatf(" %0d:%0d", open, lease_open_cycles[open])};
    $display("lease queue: %0d cycles of the thrashing phase offered, cycles by lease writes unanswered%s",
             lease_phase_cycles, counts);
    $display("lease queue: at most %0d lease writes unanswered, %0d renewals of the measured tenants written in the phase",
             lease_writes_peak, renewals_written);

    // Accept one write short of the depth. The port sees a write only from its last data beat,
    // so a queued entry that is not yet written is not counted.
    if (lease_writes_peak < LEASE_QUEUE_DEPTH - 1)
      fail($sformatf("at most %0d lease writes unanswered while the thrashing phase was offered, so the lease write queue of %0d was never full",
                     lease_writes_peak, LEASE_QUEUE_DEPTH));
  endfunction

  // Every frame of a tenant that misses into overflow lines leaves within the bound
  function automatic void report_overflow();
    foreach (model.tenants[tenant]) begin
      longint latencies[$];
      int sent;
      if (baseline_tenant.exists(tenant) || model.loose_tenant.exists(tenant)) continue;
      sent = 0;
      foreach (frame_phase[i]) begin
        frame_c frame = scenario.frames[i];
        if (frame.tenant != tenant) continue;
        sent++;
        if (board.first_beat.exists(i)) latencies.push_back(board.first_beat[i] - frame.first_offer);
      end
      latencies.sort();
      $display("overflow: tenant %0d: %0d of %0d frames left, p99 latency %0d cycles, largest %0d, limit %0d",
               tenant, latencies.size(), sent, percentile_99(latencies),
               latencies.size() > 0 ? latencies[$] : 0, OVERFLOW_LATENCY_LIMIT);
      if (latencies.size() < sent)
        fail($sformatf("overflow: %0d frames of tenant %0d never left", sent - latencies.size(),
                       tenant));
      if (latencies.size() > 0 && latencies[$] > OVERFLOW_LATENCY_LIMIT)
        fail($sformatf("overflow: a frame of tenant %0d took %0d cycles, limit %0d", tenant,
                       latencies[$], OVERFLOW_LATENCY_LIMIT));
    end
  endfunction

  // Ingress, egress and tenant counts agree once the engine is idle
  task automatic fairness_checks(int dir, fairness_meter_c counted);
    int status;
    int frames_sent;
    longint unsigned counters[14];
    longint unsigned value;
    longint unsigned frames_in;
    longint unsigned accepted;
    longint unsigned sent;
    frames_in = 0;
    frames_sent = 0;
    foreach (scenario.frames[i])
      if ((scenario.frames[i].port == PORT_NET_IN) == dir && scenario.frames[i].accepted) frames_sent++;
    for (int reason = 0; reason < INGRESS_REASONS; reason++) begin
      registers.read64((dir ? REG_INGRESS_COUNT_IN : REG_INGRESS_COUNT_OUT) + 8 * reason, value);
      frames_in += value;
      if (reason == 0) accepted = value;
      if (value != 0) $display("%s ingress %s: %0d frames", counted.name, ingress_name(reason), value);
      if (value != 0 && reason != 0 && reason != INGRESS_BUF_FULL)
        fail($sformatf("%s ingress counter %s: %0d, expected 0", counted.name, ingress_name(reason),
                       value));
    end
    if (frames_in != frames_sent)
      fail($sformatf("%s ingress counters hold %0d frames, %0d were sent", counted.name, frames_in,
                     frames_sent));
    sent = 0;
    foreach (counted.weights[tenant]) begin
      longint unsigned seen;
      seen = 1 + (counted.frames_seen.exists(tenant) ? counted.frames_seen[tenant] : 0);
      driver.stats_read(1, tenant, 0, dir, status, counters);
      if (status != STATUS_OK) fail($sformatf("STATS_READ tenant %0d: status %0d", tenant, status));
      if (counters[0] != seen)
        fail($sformatf("tenant %0d counts %0d %s sent, %0d left the engine", tenant, counters[0],
                       counted.name, seen));
      for (int i = 2; i < 14; i++)
        if (counters[i] != 0)
          fail($sformatf("tenant %0d %s drop counter %0d: %0d, expected 0", tenant, counted.name, i,
                         counters[i]));
      sent += counters[0];
    end
    $display("%s accounting: %0d frames in, %0d accepted, %0d sent", counted.name, frames_in,
             accepted, sent);
    if (sent != accepted)
      fail($sformatf("%0d %s frames accepted but %0d sent", accepted, counted.name, sent));
  endtask

  // Compare the ingress counters with the model
  task automatic check_ingress_counts(string when);
    longint unsigned value;
    for (int dir = 0; dir < 2; dir++) begin
      for (int reason = 0; reason < INGRESS_REASONS; reason++) begin
        registers.read64((dir ? REG_INGRESS_COUNT_IN : REG_INGRESS_COUNT_OUT) + 8 * reason, value);
        if (value != model.ingress[dir][reason])
          fail($sformatf("%s: ingress counter dir %0d %s: %0d, expected %0d", when, dir,
                         ingress_name(reason), value, model.ingress[dir][reason]));
      end
    end
    $display("[%0d] %s: ingress counters match the model", tb_top_pkg::cycle, when);
  endtask

  // Offer the rest of a frame without sof, as a sender that saw no reset would
  task automatic send_tail(frame_c frame, int first_beat);
    int beats;
    beats = (frame.data.size() + 63) / 64;
    for (int beat = first_beat; beat < beats; beat++) begin
      logic [511:0] data;
      logic [63:0] keep;
      pack_beat(frame.data, beat, data, keep);
      net_in.tdata <= data;
      net_in.tkeep <= keep;
      net_in.tlast <= beat == beats - 1;
      net_in.tuser <= 32'(frame.tenant << 1);
      net_in.tvalid <= 1;
      do @(posedge clk); while (!net_in.tready);
    end
    net_in.tvalid <= 0;
    net_in.tlast <= 0;
    $display("[%0d] tail of frame %0d offered from beat %0d without sof", tb_top_pkg::cycle,
             frame.number, first_beat);
  endtask

  // Read CTX_EPOCH in the first cycle after reset
  task automatic first_cycle_read();
    logic [31:0] read_data;
    lite.araddr <= REG_CTX_EPOCH;
    lite.arvalid <= 1;
    do @(posedge clk); while (!lite.arready);
    lite.arvalid <= 0;
    while (!lite.rvalid) @(posedge clk);
    read_data = lite.rdata;
    $display("[%0d] first-cycle read of CTX_EPOCH: %h", tb_top_pkg::cycle, read_data);
    if (read_data != 0) fail($sformatf("CTX_EPOCH reads %h after reset, reset value 0", read_data));
  endtask

  // Frames of one phase, the one held for a reset left out
  task automatic push_phase(int phase, output frame_c victim);
    victim = null;
    foreach (scenario.frames[i]) begin
      if (scenario.frames[i].phase != phase) continue;
      if (scenario.frames[i].hold == HOLD_PHASE) victim = scenario.frames[i];
      else push(scenario.frames[i]);
    end
  endtask

  // Reset with a frame open on network ingress, then with one open on host egress
  task automatic drive_reset_open();
    frame_c victim;
    frame_c cut;
    int stall;
    bit tail_done;

    // Cut a long frame on network ingress
    push_phase(0, victim);
    push(victim);
    while (!frame_open[PORT_NET_IN]) @(posedge clk);
    cycles($urandom_range(40, 4));
    if (!frame_open[PORT_NET_IN]) fail("the network ingress frame closed before the reset");
    $display("[%0d] reset with frame %0d open on network ingress", tb_top_pkg::cycle, victim.number);
    cut = victim;
    reset_engine($urandom_range(8, 1));
    tail_done = 0;
    fork
      begin
        send_tail(cut, 2);
        tail_done = 1;
      end
    join_none
    first_cycle_read();

    // The tail is discarded once the port opens
    bring_up(1);
    wait (tail_done);
    cycles(100);
    push_phase(1, victim);
    wait_drained(200000);
    check_ingress_counts("after the tail");

    // Reset while a decrypted frame leaves slowly on host egress
    stall = host_rx.stall_percent;
    host_rx.stall_percent = 95;
    push(victim);
    while (!frame_open[PORT_HOST_OUT]) @(posedge clk);
    cycles($urandom_range(40, 4));
    if (!frame_open[PORT_HOST_OUT]) fail("the host egress frame closed before the reset");
    $display("[%0d] reset with frame %0d open on host egress", tb_top_pkg::cycle, victim.number);
    reset_engine($urandom_range(8, 1));
    host_rx.stall_percent = stall;
    first_cycle_read();
    bring_up(2);
    push_phase(2, victim);
    $display("[%0d] %0d frames lost at reset", tb_top_pkg::cycle, board.lost_at_reset);
  endtask

  // Memory error tests
  int mem_errors_handled;
  int mem_gap = 100;
  bit mem_background_fast;
  bit mem_background_done;

  // Trace and pace the memory error steps
  task automatic mem_error_setup();
    memory.trace = $test$plusargs("mem_trace");
    void'($value$plusargs("background_gap=%d", mem_gap));
    lease_setup();
  endtask

  // Shorten the lease and check every number sent against the acknowledged leases
  task automatic lease_setup();
    int lease;
    lease_check = 1;
    if ($value$plusargs("seq_lease=%d", lease)) begin
      wait_ready();
      registers.write_ok(REG_SEQ_LEASE, lease);
      memory.seq_lease = lease;
      $display("[%0d] SEQ_LEASE %0d", tb_top_pkg::cycle, lease);
    end
  endtask

  // Hand each error response on an SA record to the model as it is answered
  task automatic watch_mem_errors();
    forever begin
      @(posedge clk);
      while (mem_errors_handled < memory.errors.size()) begin
        host_memory_c::error_seen_t seen;
        int sa;
        seen = memory.errors[mem_errors_handled++];
        sa = memory.record_of(seen.addr);
        if (sa < 0) continue;
        // A lease write that no fill should have made has already failed the run
        if (!seen.write) model.mem_error(MEM_ACCESS_FILL, sa);
        else if (seen.partial && !seen.stray) model.mem_error(MEM_ACCESS_LEASE, sa);
        else if (seen.partial) continue;
        else model.mem_error(MEM_ACCESS_WRITE_BACK, sa);
      end
    end
  endtask

  // Send other tenants' frames at a steady pace beside the steps
  task automatic mem_background();
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.mem_group != 0) continue;
      while (!mem_background_fast && host_dma.queue.size() + mac_rx.queue.size() > 2) cycles(8);
      push(frame);
      if (!mem_background_fast) cycles(mem_gap);
    end
    $display("[%0d] background frames all sent", tb_top_pkg::cycle);
    mem_background_done = 1;
  endtask

  function automatic longint unsigned record_address(int sa);
    return driver.ctx_base + longint'(sa) * CTX_RECORD_BYTES;
  endfunction

  // Refuse the next read or write of an SA's record
  function automatic void fail_record_read(sa_c sa, int resp, int delay = 0, int beat = -1);
    memory.fail_reads(record_address(sa.index), record_address(sa.index) + CTX_RECORD_BYTES, 1, resp,
                      delay, beat);
  endfunction

  function automatic void fail_record_write(sa_c sa, int strobes, int resp);
    memory.fail_writes(record_address(sa.index), record_address(sa.index) + CTX_RECORD_BYTES, strobes,
                       1, resp);
  endfunction

  function automatic int record_accesses(sa_c sa, bit write);
    if (write) return memory.record_writes.exists(sa.index) ? memory.record_writes[sa.index] : 0;
    return memory.record_reads.exists(sa.index) ? memory.record_reads[sa.index] : 0;
  endfunction

  // An access that met an error is never repeated and a failed fill writes nothing
  function automatic void check_accesses(string step, sa_c sa, bit write, int expected);
    if (record_accesses(sa, write) != expected)
      fail($sformatf("%s: %0d %s of the record of SA %0d, expected %0d", step,
                     record_accesses(sa, write), write ? "writes" : "reads", sa.index, expected));
  endfunction

  function automatic int tenant_pending(int tenant);
    int count;
    count = 0;
    foreach (board.queues[key])
      for (int i = 0; i < board.queues[key].size(); i++)
        if (board.queues[key][i].tenant == tenant) count++;
    return count;
  endfunction

  // Wait until a tenant's frames have left and its counters match the model
  task automatic mem_settle(int tenant);
    longint start;
    bit equal;
    string difference;
    start = tb_top_pkg::cycle;
    do begin
      int status;
      longint unsigned counters[14];
      while (tenant_pending(tenant) > 0 && tb_top_pkg::cycle - start < 60000) cycles(64);
      equal = 1;
      for (int dir = 0; dir < 2; dir++) begin
        driver.stats_read(1, tenant, 0, dir, status, counters);
        if (status != STATUS_OK) fail($sformatf("STATS_READ tenant %0d: status %0d", tenant, status));
        foreach (counters[i]) begin
          if (counters[i] != model.tenant_counter(tenant, dir, i) && equal) begin
            equal = 0;
            difference = $sformatf("dir %0d counter %0d is %0d, expected %0d", dir, i, counters[i],
                                   model.tenant_counter(tenant, dir, i));
          end
        end
      end
      if (!equal) cycles(500);
    end while (!equal && tb_top_pkg::cycle - start < 60000);
    if (!equal) fail($sformatf("tenant %0d does not settle: %s, %0d frames pending", tenant,
                               difference, tenant_pending(tenant)));
    else $display("[%0d] tenant %0d settled", tb_top_pkg::cycle, tenant);
  endtask

  // Send a group at once, or one frame at a time with a gap after each
  task automatic mem_send(int group, int tenant, bit each = 0);
    frame_c sent[$];
    foreach (scenario.frames[i]) begin
      frame_c frame = scenario.frames[i];
      if (frame.mem_group != group) continue;
      push(frame);
      sent.push_back(frame);
      if (each) begin
        longint start;
        while (!frame.accepted) cycles(1);
        start = tb_top_pkg::cycle;
        while (tenant_pending(tenant) > 0 && tb_top_pkg::cycle - start < 50000) cycles(16);
        cycles(400);
      end
    end
    if (sent.size() == 0) fail($sformatf("group %0d has no frames", group));
    $display("[%0d] group %0d: %0d frames sent", tb_top_pkg::cycle, group, sent.size());
    foreach (sent[i]) while (!sent[i].accepted) cycles(1);
    mem_settle(tenant);
  endtask

  // Wait for error responses up to a total
  task automatic expect_mem_errors(int total, string step);
    longint start;
    start = tb_top_pkg::cycle;
    while (memory.errors.size() < total && tb_top_pkg::cycle - start < 20000) cycles(16);
    cycles(200);
    if (memory.errors.size() != total)
      fail($sformatf("%s: %0d error responses answered, expected %0d", step, memory.errors.size(),
                     total));
  endtask

  // STATUS.MEM_ERROR is set, and clears on a write of one
  task automatic check_mem_status(string step);
    logic [31:0] status;
    registers.read_ok(REG_STATUS, status);
    if (!status[2]) fail($sformatf("%s: STATUS.MEM_ERROR is clear after an error response", step));
    registers.write_ok(REG_STATUS, 32'h4);
    registers.read_ok(REG_STATUS, status);
    if (status[2]) fail($sformatf("%s: STATUS.MEM_ERROR stays set after a write of one", step));
    $display("[%0d] %s: STATUS.MEM_ERROR set and cleared", tb_top_pkg::cycle, step);
  endtask

  task automatic mem_command(string name, byte unsigned record[128], int expected);
    int status;
    driver.submit_status(record, status);
    $display("[%0d] %s: status %0d, expected %0d", tb_top_pkg::cycle, name, status, expected);
    if (status != expected) fail($sformatf("%s: status %0d, expected %0d", name, status, expected));
  endtask

  function automatic void command_record(int opcode, int tenant, int sa,
                                         ref byte unsigned record[128]);
    record = '{default: 0};
    record[CMD_OFF_OPCODE] = opcode;
    record[CMD_OFF_TENANT] = tenant;
    driver.put_bytes(record, CMD_OFF_SA, sa, 2);
  endfunction

  function automatic void update_record(sa_c sa, ref byte unsigned record[128]);
    sa_c update;
    foreach (scenario.sas[i])
      if (scenario.sas[i].index == sa.index && scenario.sas[i].phase == UPDATE_PHASE)
        update = scenario.sas[i];
    driver.sa_record(update, sa.tenant, record);
    record[CMD_OFF_OPCODE] = OP_SA_UPDATE;
    record[CMD_OFF_FLAGS] = 0;
    record[CMD_OFF_SUITE_MODE] = 0;
    driver.put_bytes(record, CMD_OFF_WINDOW, 0, 2);
    driver.put_bytes(record, CMD_OFF_SPI, 0, 4);
  endfunction

  // Fail the fetch of one command, which then changes nothing
  task automatic fetch_error(string name, byte unsigned record[128]);
    int total;
    total = memory.errors.size() + 1;
    memory.fail_reads(driver.cmd_base, driver.cmd_base + (128 << driver.cmd_log2), 1, 2);
    driver.fetch_error_armed = 1;
    mem_command({name, " with a fetch error"}, record, STATUS_MEM_ERROR);
    driver.fetch_error_armed = 0;
    expect_mem_errors(total, {name, " fetch"});
    check_mem_status({name, " fetch"});
  endtask

  // Fail the record fill of an SA command
  task automatic command_fill_error(string name, sa_c sa, byte unsigned record[128]);
    int total;
    total = memory.errors.size() + 1;
    fail_record_read(sa, 3);
    mem_command({name, " with a fill error"}, record, STATUS_MEM_ERROR);
    expect_mem_errors(total, {name, " fill"});
    check_mem_status({name, " fill"});
  endtask

  function automatic sa_c victim(int index);
    if (!model.sas.exists(index)) begin
      fail($sformatf("the scenario has no SA %0d", index));
      return null;
    end
    return model.sas[index];
  endfunction

  // Packets waiting on a failed fill are dropped, and the next packet fills again
  task automatic mem_error_fill();
    sa_c outbound;
    sa_c inbound;
    int reads[2];
    int writes[2];
    int total;
    outbound = victim(48);
    inbound = victim(49);
    mem_send(1, 3);
    driver.flush(3, total);
    if (total != STATUS_OK) fail($sformatf("FLUSH tenant 3: status %0d", total));
    cycles(200);
    reads = '{record_accesses(outbound, 0), record_accesses(inbound, 0)};
    writes = '{record_accesses(outbound, 1), record_accesses(inbound, 1)};
    total = memory.errors.size() + 2;

    // Answer late, so that every packet of the group waits on the fill
    // The inbound record carries its error on one middle beat only.
    fail_record_read(outbound, 2, 1500);
    fail_record_read(inbound, 3, 1500, 9);
    mem_send(2, 3);
    expect_mem_errors(total, "fills");
    check_accesses("failed fill", outbound, 0, reads[0] + 1);
    check_accesses("failed fill", inbound, 0, reads[1] + 1);
    check_accesses("failed fill", outbound, 1, writes[0]);
    check_accesses("failed fill", inbound, 1, writes[1]);
    check_mem_status("fills");
    mem_send(3, 3);
  endtask

  // Fetch errors on every opcode, then fill errors under SA_DELETE and SA_UPDATE
  task automatic mem_error_command();
    byte unsigned record[128];
    sa_c outbound;
    sa_c inbound;
    sa_c added;
    tenant_c moved;
    int reads[2];
    int status;
    outbound = victim(48);
    inbound = victim(49);
    foreach (scenario.sas[i]) if (scenario.sas[i].index == 50) added = scenario.sas[i];
    mem_send(1, 3);

    command_record(OP_NOP, 3, 0, record);
    fetch_error("NOP", record);
    driver.sa_record(added, 3, record);
    fetch_error("SA_ADD", record);
    update_record(outbound, record);
    fetch_error("SA_UPDATE", record);
    command_record(OP_SA_DELETE, 3, outbound.index, record);
    fetch_error("SA_DELETE", record);
    moved = new();
    moved.number = 3;
    moved.weight = 1;
    moved.default_action = DEFAULT_DROP;
    moved.sa_base = 0;
    moved.sa_count = 1;
    driver.tenant_record(moved, record);
    fetch_error("TENANT_SET", record);
    command_record(OP_STATS_READ, 3, 0, record);
    record[CMD_OFF_FLAGS] = 1 << CMD_FLAG_BY_TENANT;
    fetch_error("STATS_READ", record);
    reads = '{record_accesses(outbound, 0), record_accesses(inbound, 0)};
    command_record(OP_FLUSH, 3, 0, record);
    fetch_error("FLUSH", record);

    // The SA that SA_ADD failed to add is added now, and everything runs on
    driver.sa_add(added, 3, status);
    if (status != model.sa_add(added, 3)) fail($sformatf("SA_ADD %0d: status %0d", added.index, status));
    mem_send(2, 3);
    check_accesses("FLUSH with a fetch error", outbound, 0, reads[0]);
    check_accesses("FLUSH with a fetch error", inbound, 0, reads[1]);

    // Fill errors for commands on SAs that are not cached
    driver.flush(3, status);
    if (status != STATUS_OK) fail($sformatf("FLUSH tenant 3: status %0d", status));
    command_record(OP_SA_DELETE, 3, outbound.index, record);
    command_fill_error("SA_DELETE", outbound, record);
    update_record(inbound, record);
    command_fill_error("SA_UPDATE", inbound, record);
    mem_send(3, 3);
    command_record(OP_NOP, 3, 0, record);
    mem_command("NOP", record, STATUS_OK);
  endtask

  // Send a group whose miss evicts an SA, and fail that write-back
  task automatic evict_write_error(sa_c sa, int group, int resp, string name);
    int total;
    int writes;
    total = memory.errors.size() + 1;
    writes = record_accesses(sa, 1);
    fail_record_write(sa, STROBES_FULL, resp);
    mem_send(group, sa.tenant);
    expect_mem_errors(total, name);
    check_accesses(name, sa, 1, writes + 1);
    check_mem_status(name);
  endtask

  // Delete an SA whose last write-back failed
  // Its record holds the SA only if an earlier write-back stored it, which the specification
  // leaves open, so NO_SA is taken as well as OK.
  task automatic delete_stale(sa_c sa, string name);
    byte unsigned record[128];
    int status;
    void'(model.sa_delete(sa.index, sa.tenant));
    command_record(OP_SA_DELETE, sa.tenant, sa.index, record);
    driver.submit_status(record, status);
    $display("[%0d] %s: status %0d, expected %0d or %0d", tb_top_pkg::cycle, name, status, STATUS_OK,
             STATUS_NO_SA);
    if (status != STATUS_OK && status != STATUS_NO_SA)
      fail($sformatf("%s: status %0d, expected %0d or %0d", name, status, STATUS_OK, STATUS_NO_SA));
  endtask

  // Write-back, completion, event and MSI writes that memory refuses
  task automatic mem_error_writes();
    byte unsigned record[128];
    sa_c evicted;
    sa_c deleted;
    sa_c flushed;
    int total;
    int status;
    int msi_before;
    logic [31:0] lost_before;
    longint slot;
    longint start;
    evicted = victim(48);
    deleted = victim(50);
    flushed = victim(64);

    // Evict an SA whose write-back fails, then delete it as a driver should
    mem_send(1, 3);
    evict_write_error(evicted, 2, 3, "write-back on eviction");
    delete_stale(evicted, "SA_DELETE after a failed write-back");

    // SA_DELETE takes effect on chip and the driver clears the record
    mem_send(3, 3);
    total = memory.errors.size() + 1;
    fail_record_write(deleted, STROBES_FULL, 2);
    command_record(OP_SA_DELETE, 3, deleted.index, record);
    void'(model.sa_delete(deleted.index, 3));
    mem_command("SA_DELETE with a write-back error", record, STATUS_MEM_ERROR);
    expect_mem_errors(total, "SA_DELETE write-back");
    check_mem_status("SA_DELETE write-back");
    memory.write8(record_address(deleted.index) + CTX_OFF_VALID, 0);
    mem_send(4, 3);

    // FLUSH of tenant 4, whose caps leave its SA in a way, also completes with the error
    mem_send(8, 4);
    total = memory.errors.size() + 1;
    fail_record_write(flushed, STROBES_FULL, 3);
    command_record(OP_FLUSH, 4, 0, record);
    mem_command("FLUSH with a write-back error", record, STATUS_MEM_ERROR);
    expect_mem_errors(total, "FLUSH write-back");
    check_mem_status("FLUSH write-back");
    delete_stale(flushed, "SA_DELETE after a failed FLUSH write-back");

    // Completion write
    total = memory.errors.size() + 1;
    memory.fail_writes(driver.cpl_base, driver.cpl_base + (128 << driver.cpl_log2), STROBES_ANY, 1, 2);
    driver.completion_error_armed = 1;
    command_record(OP_NOP, 3, 0, record);
    driver.submit_status(record, status);
    driver.completion_error_armed = 0;
    if (!driver.completion_lost)
      fail($sformatf("NOP completion written with status %0d despite its error response", status));
    expect_mem_errors(total, "completion write");
    check_mem_status("completion write");
    mem_command("NOP after a failed completion", record, STATUS_OK);

    // Event write, whose slot then holds an EVENTS_LOST record of one
    cycles(2 * coal_timer + 2000);
    driver.collect_events();
    registers.read_ok(REG_EVENTS_LOST, lost_before);
    slot = memory.evt_covered_upto;
    total = memory.errors.size() + 1;
    memory.fail_writes(driver.evt_base, driver.evt_base + (64 << driver.evt_log2), STROBES_ANY, 1, 3);
    mem_send(5, 3);
    expect_mem_errors(total, "event write");
    cycles(2000);
    driver.collect_events();
    check_event_slots("event write", '{slot}, '{1}, lost_before, 0);
    check_mem_status("event write");

    // MSI write, then one that memory accepts
    total = memory.errors.size() + 1;
    memory.fail_writes(driver.msi_addr, driver.msi_addr + 4, STROBES_PARTIAL, 1, 2);
    mem_send(6, 3);
    expect_mem_errors(total, "MSI write");
    check_mem_status("MSI write");
    msi_before = memory.msi_count;
    mem_send(7, 3);
    start = tb_top_pkg::cycle;
    while (memory.msi_count == msi_before && tb_top_pkg::cycle - start < 20000) cycles(64);
    if (memory.msi_count == msi_before) fail("no MSI follows the one that memory refused");
  endtask

  // The refused lease write extends the given end by one lease
  function automatic void check_lease_error(sa_c sa, longint unsigned from);
    int lease;
    host_memory_c::error_seen_t seen;
    seen = memory.errors[$];
    if (!$value$plusargs("seq_lease=%d", lease)) lease = 65536;
    if (memory.record_of(seen.addr) != sa.index || !seen.partial)
      fail($sformatf("the last error response was at %h, not a lease write of SA %0d", seen.addr,
                     sa.index));
    else if (seen.lease != from + lease)
      fail($sformatf("SA %0d: refused lease write of %0d, expected %0d + %0d", sa.index, seen.lease,
                     from, lease));
  endfunction

  // Fail a renewal, with one packet at a time so that the expiry falls between two packets
  // The first packet goes before the rule, so that no lease write of SA_ADD meets it.
  task automatic renewal_error(sa_c sa, int group);
    int total;
    mem_send(1, sa.tenant);
    total = memory.errors.size() + 1;
    fail_record_write(sa, STROBES_PARTIAL, 2);
    mem_send(group, sa.tenant, 1);
    expect_mem_errors(total, "lease renewal");
    check_lease_error(sa, lease_acked.exists(sa.index) ? lease_acked[sa.index] : 0);
  endtask

  // Lease write errors at a renewal and at a fill
  task automatic mem_error_lease();
    sa_c renewed;
    sa_c filled;
    longint unsigned start;
    int total;
    int status;
    renewed = victim(48);
    filled = victim(49);

    // Renewal
    renewal_error(renewed, 5);
    $display("[%0d] SA %0d sent %0d packets under leases up to %0d", tb_top_pkg::cycle,
             renewed.index, renewed.sent_packets,
             lease_acked.exists(renewed.index) ? lease_acked[renewed.index] : 0);
    if (renewed.drops[DROP_HARD_LIFE] == 0) fail("no packet followed the failed lease renewal");
    check_mem_status("lease renewal");

    // Lease write of a fill after FLUSH
    // The model expires the SA before its packet arrives, because that packet waits on the lease.
    mem_send(2, 3, 1);
    driver.flush(3, status);
    if (status != STATUS_OK) fail($sformatf("FLUSH tenant 3: status %0d", status));
    total = memory.errors.size() + 1;
    fail_record_write(filled, STROBES_PARTIAL, 3);
    start = filled.next_seq;
    filled.expired = 1;
    mem_send(3, 3, 1);
    expect_mem_errors(total, "lease write at fill");
    check_lease_error(filled, start);
    check_mem_status("lease write at fill");
    mem_send(4, 3, 1);
  endtask

  // Blocked SAs and a lease-error expiry kept in the record
  function automatic sa_c scenario_sa(int index, int phase);
    foreach (scenario.sas[i])
      if (scenario.sas[i].index == index && scenario.sas[i].phase == phase) return scenario.sas[i];
    fail($sformatf("the scenario has no SA %0d in phase %0d", index, phase));
    return null;
  endfunction

  task automatic mem_flush(int tenant, int expected, string name);
    int status;
    driver.flush(tenant, status);
    $display("[%0d] %s: FLUSH of tenant %0d, status %0d, expected %0d", tb_top_pkg::cycle, name,
             tenant, status, expected);
    if (status != expected) fail($sformatf("%s: FLUSH status %0d, expected %0d", name, status, expected));
  endtask

  // Store the tenant's records with an OKAY write-back, so that memory holds each SA as valid
  task automatic store_records(sa_c first, sa_c second = null);
    mem_flush(first.tenant, STATUS_OK, "store");
    model.record_stored(first.index);
    if (second != null) model.record_stored(second.index);
  endtask

  // Per-SA counters against the model
  task automatic check_sa_counters(sa_c sa, string name);
    int status;
    longint unsigned counters[14];
    driver.stats_read(0, sa.tenant, sa.index, sa.dir, status, counters);
    if (status != STATUS_OK) fail($sformatf("%s: STATS_READ SA %0d status %0d", name, sa.index, status));
    foreach (counters[i])
      if (status == STATUS_OK && counters[i] != model.sa_counter(sa, i))
        fail($sformatf("%s: SA %0d counter %0d is %0d, expected %0d", name, sa.index, i,
                       counters[i], model.sa_counter(sa, i)));
    $display("[%0d] %s: SA %0d counters read, %0d sent and %0d HARD_LIFE drops expected",
             tb_top_pkg::cycle, name, sa.index, model.sa_counter(sa, 0),
             sa.drops[DROP_HARD_LIFE]);
  endtask

  task automatic mem_sa_add(sa_c sa, string name);
    int status;
    int expected;
    expected = model.sa_add(sa, sa.tenant);
    driver.sa_add(sa, sa.tenant, status);
    $display("[%0d] %s: SA_ADD %0d, status %0d, expected %0d", tb_top_pkg::cycle, name, sa.index,
             status, expected);
    if (status != expected)
      fail($sformatf("%s: SA_ADD %0d status %0d, expected %0d", name, sa.index, status, expected));
  endtask

  task automatic mem_sa_delete(sa_c sa, string name, int expected_status = -1);
    byte unsigned record[128];
    int expected;
    expected = model.sa_delete(sa.index, sa.tenant);
    if (expected_status >= 0) expected = expected_status;
    command_record(OP_SA_DELETE, sa.tenant, sa.index, record);
    mem_command({name, ": SA_DELETE"}, record, expected);
  endtask

  task automatic mem_sa_update(sa_c sa, string name);
    byte unsigned record[128];
    update_record(sa, record);
    mem_command({name, ": SA_UPDATE"}, record, model.sa_update(scenario_sa(sa.index, UPDATE_PHASE),
                                                               sa.tenant));
  endtask

  task automatic mem_stats_read(sa_c sa, string name);
    byte unsigned record[128];
    command_record(OP_STATS_READ, sa.tenant, sa.index, record);
    record[CMD_OFF_FLAGS] = sa.dir << CMD_FLAG_DIR_IN;
    mem_command({name, ": STATS_READ"}, record, model.command_status(record));
  endtask

  // Fail the write-back of an SA under a FLUSH of its tenant
  task automatic flush_write_error(sa_c sa, string name);
    int total;
    total = memory.errors.size() + 1;
    fail_record_write(sa, STROBES_FULL, 2);
    mem_flush(sa.tenant, STATUS_MEM_ERROR, name);
    expect_mem_errors(total, name);
    check_mem_status(name);
  endtask

  // Check that a step read no record of the SA, and count from its end
  function automatic void no_reads(string step, sa_c sa, ref int reads);
    check_accesses(step, sa, 0, reads);
    reads = record_accesses(sa, 0);
  endfunction

  // An SA whose write-back failed: packets dropped with no fill, commands refused, then recovery
  task automatic blocked_sa_checks(sa_c sa, int packets, string name);
    int reads;
    reads = record_accesses(sa, 0);
    mem_send(packets, sa.tenant);
    no_reads({name, ", packets"}, sa, reads);
    mem_sa_update(sa, name);
    no_reads({name, ", SA_UPDATE"}, sa, reads);
    mem_stats_read(sa, name);
    no_reads({name, ", STATS_READ"}, sa, reads);
    mem_send(packets + 1, sa.tenant);
    no_reads({name, ", packets after the commands"}, sa, reads);
    mem_sa_delete(sa, name);
    mem_sa_add(scenario_sa(sa.index, 1), name);
    mem_send(packets + 2, sa.tenant);
  endtask

  // Inbound SA 49 is evicted, outbound SA 64 is flushed, and both write-backs fail
  task automatic mem_error_writeback();
    sa_c inbound;
    sa_c outbound;
    inbound = victim(49);
    outbound = victim(64);

    // Store the inbound record, then move its window past the stored one
    mem_send(1, 3);
    store_records(inbound);
    mem_send(2, 3);
    evict_write_error(inbound, 3, 2, "inbound write-back on eviction");
    blocked_sa_checks(inbound, 4, "blocked inbound SA");

    // The same for the outbound SA under FLUSH
    mem_send(7, 4);
    store_records(outbound);
    mem_send(8, 4);
    flush_write_error(outbound, "outbound write-back under FLUSH");
    blocked_sa_checks(outbound, 9, "blocked outbound SA");
  endtask

  // SA_DELETE write-backs that fail leave valid records, which nothing may read again
  task automatic mem_error_delete_wb();
    sa_c deleted[2];
    int reads;
    deleted = '{victim(50), victim(51)};
    mem_send(1, 3);
    store_records(deleted[0], deleted[1]);
    mem_send(2, 3);
    foreach (deleted[i]) begin
      int total;
      total = memory.errors.size() + 1;
      fail_record_write(deleted[i], STROBES_FULL, i ? 3 : 2);
      mem_sa_delete(deleted[i], $sformatf("SA %0d with a write-back error", deleted[i].index),
                    STATUS_MEM_ERROR);
      expect_mem_errors(total, "SA_DELETE write-back");
      check_mem_status("SA_DELETE write-back");
    end

    // Packets never revive the outbound SA, before or after an SA_ADD that meets its record
    reads = record_accesses(deleted[0], 0);
    mem_send(3, 3);
    no_reads("packets after a failed SA_DELETE write-back", deleted[0], reads);
    mem_stats_read(deleted[0], "deleted SA");
    no_reads("STATS_READ after a failed SA_DELETE write-back", deleted[0], reads);
    mem_sa_add(scenario_sa(deleted[0].index, 1), "stale record");
    mem_send(4, 3);

    // The driver clears both valid bytes, and both SAs are added again
    foreach (deleted[i]) begin
      memory.write8(record_address(deleted[i].index) + CTX_OFF_VALID, 0);
      model.record_cleared(deleted[i].index);
      mem_sa_add(scenario_sa(deleted[i].index, 1), "cleared record");
    end
    mem_send(5, 3);
  endtask

  // A lease-error expiry outlasts SA_UPDATE, eviction and a fill
  task automatic mem_error_lease_evict();
    sa_c expired;
    expired = victim(48);
    renewal_error(expired, 2);
    if (!expired.lease_expired) fail("the failed lease renewal did not expire the SA in the model");
    check_mem_status("lease renewal");
    mem_sa_update(expired, "cached");
    mem_send(3, 3);

    // Evict the line, fill it again, and update once more
    mem_flush(3, STATUS_OK, "evict");
    mem_send(4, 3);
    coverage.sample_lease_expiry("refill");
    mem_sa_update(expired, "filled again");
    mem_send(5, 3);
    check_sa_counters(expired, "expired SA");
    mem_sa_delete(expired, "expired SA");
    mem_sa_add(scenario_sa(expired.index, 1), "expired SA");
    mem_send(6, 3);
  endtask

  // Event record writes that memory refuses
  // A rewrite later than this after the refusal is not taken as written at once.
  localparam int REWRITE_CYCLES = 500;
  localparam int EVENT_ERROR_DELAY = 200;

  // Refuse the writes of an event slot, counted from the first slot not yet covered
  function automatic longint fail_event_slot(int ahead, int count, int resp, int delay);
    longint slot;
    longint unsigned address;
    slot = memory.evt_covered_upto + ahead;
    address = driver.evt_base + (slot % (1 << driver.evt_log2)) * 64;
    memory.fail_writes(address, address + 64, STROBES_ANY, count, resp, delay);
    $display("[%0d] event slot %0d: the next %0d writes are refused", tb_top_pkg::cycle, slot, count);
    return slot;
  endfunction

  // Send a group of several tenants' frames and wait until each tenant settles
  task automatic event_send(int group);
    frame_c sent[$];
    bit tenants[int];
    foreach (scenario.frames[i]) begin
      if (scenario.frames[i].mem_group != group) continue;
      push(scenario.frames[i]);
      sent.push_back(scenario.frames[i]);
      tenants[scenario.frames[i].tenant] = 1;
    end
    if (sent.size() == 0) fail($sformatf("group %0d has no frames", group));
    $display("[%0d] group %0d: %0d frames sent", tb_top_pkg::cycle, group, sent.size());
    foreach (sent[i]) while (!sent[i].accepted) cycles(1);
    foreach (tenants[tenant]) mem_settle(tenant);
  endtask

  // Let drop summaries, rewrites and MSIs finish, then take the records
  task automatic event_quiet();
    cycles(coal_timer + 1500);
    driver.collect_events();
  endtask

  // Absolute event slot that EVT_PROD names
  task automatic read_event_producer(output longint slot);
    logic [31:0] produced;
    int size;
    int ahead;
    size = 1 << driver.evt_log2;
    driver.read_producer(produced);
    ahead = (produced - driver.evt_cons) % (2 * size);
    if (ahead < 0) ahead += 2 * size;
    if (ahead > size)
      fail($sformatf("EVT_PROD %0d is %0d records past EVT_CONS %0d in a ring of %0d", produced,
                     ahead, driver.evt_cons, size));
    slot = memory.evt_consumed + ahead;
  endtask

  // EVT_PROD never passes a slot without a record answered OKAY
  task automatic watch_event_producer();
    longint last;
    last = 0;
    forever begin
      longint slot;
      cycles(48);
      read_event_producer(slot);
      if (slot > memory.evt_covered_upto)
        fail($sformatf("EVT_PROD covers event slot %0d, but slot %0d has no record answered OKAY",
                       slot - 1, memory.evt_covered_upto));
      if (slot < last) fail($sformatf("EVT_PROD moves back from slot %0d to %0d", last, slot));
      last = slot;
    end
  endtask

  // EVT_PROD covers every record answered OKAY and none is in flight
  task automatic check_ring_settled(string step);
    longint slot;
    cycles(200);
    read_event_producer(slot);
    if (slot != memory.evt_covered_upto || memory.evt_in_flight.size() != 0)
      fail($sformatf("%s: EVT_PROD at slot %0d, %0d slots covered, %0d writes in flight", step, slot,
                     memory.evt_covered_upto, memory.evt_in_flight.size()));
  endtask

  // Sum of the counts of the EVENTS_LOST records taken so far
  function automatic longint unsigned lost_reported();
    longint unsigned total;
    total = 0;
    foreach (driver.events[j]) if (driver.events[j].kind == EVT_EVENTS_LOST) total += driver.events[j].count;
    return total;
  endfunction

  function automatic event_c record_in_slot(longint slot);
    foreach (driver.events[j]) if (driver.events[j].slot == slot) return driver.events[j];
    return null;
  endfunction

  // Each refused slot holds an EVENTS_LOST record that counts its event
  // Events lost another way in the step (on a full NULL_SA queue) may be counted in the same
  // record, so the count may exceed one by as many. At least the given number of records must be
  // issued behind the first refused write, or the step tests nothing.
  task automatic check_event_slots(string step, longint slots[$], int refusals[$],
                                   longint unsigned lost_before, int behind);
    logic [31:0] lost;
    longint unsigned extra;
    registers.read_ok(REG_EVENTS_LOST, lost);
    extra = lost - lost_before - slots.size();
    $display("[%0d] %s: EVENTS_LOST %0d, %0d more than before, %0d slots refused", tb_top_pkg::cycle,
             step, lost, lost - lost_before, slots.size());
    if (lost < lost_before + slots.size()) begin
      fail($sformatf("%s: EVENTS_LOST reads %0d, expected at least %0d", step, lost,
                     lost_before + slots.size()));
      extra = 0;
    end
    foreach (slots[i]) begin
      longint slot;
      event_c item;
      int writes;
      slot = slots[i];
      writes = memory.evt_writes.exists(slot) ? memory.evt_writes[slot] : 0;
      item = record_in_slot(slot);
      if (!memory.evt_failures.exists(slot) || memory.evt_failures[slot] != refusals[i]) begin
        fail($sformatf("%s: slot %0d has %0d refused writes, expected %0d", step, slot,
                       memory.evt_failures.exists(slot) ? memory.evt_failures[slot] : 0, refusals[i]));
        continue;
      end
      $display("[%0d] %s: slot %0d written %0d times, rewritten %0d cycles after the refusal, %0d records issued behind it",
               tb_top_pkg::cycle, step, slot, writes,
               memory.evt_rewrite_at.exists(slot) ? memory.evt_rewrite_at[slot] - memory.evt_failed_at[slot] : -1,
               memory.issued_behind(slot));
      if (writes != refusals[i] + 1)
        fail($sformatf("%s: slot %0d written %0d times, expected %0d", step, slot, writes,
                       refusals[i] + 1));
      if (!memory.evt_rewrite_at.exists(slot) ||
          memory.evt_rewrite_at[slot] - memory.evt_failed_at[slot] > REWRITE_CYCLES)
        fail($sformatf("%s: slot %0d is not written again within %0d cycles of its refusal", step,
                       slot, REWRITE_CYCLES));
      if (i == 0 && memory.issued_behind(slot) < behind)
        fail($sformatf("%s: %0d records issued behind the refused write of slot %0d, expected at least %0d",
                       step, memory.issued_behind(slot), slot, behind));
      if (item == null)
        fail($sformatf("%s: the driver never took slot %0d", step, slot));
      else if (item.kind != EVT_EVENTS_LOST || item.count < 1 || item.count > 1 + extra)
        fail($sformatf("%s: slot %0d holds %s, expected EVENTS_LOST of %0d", step, slot, item.text(),
                       1 + extra));
      else
        $display("[%0d] %s: slot %0d holds EVENTS_LOST of %0d", tb_top_pkg::cycle, step, slot,
                 item.count);
    end
    check_ring_settled(step);
  endtask

  // Refuse one slot, then a slot and its rewrite, then two slots with records between them
  task automatic mem_error_events();
    sa_c filled;
    logic [31:0] lost_before;
    longint slots[$];
    int total;
    filled = victim(48);
    fork
      watch_event_producer();
    join_none

    // Warm the SA, then flush it so that its packets fill again
    mem_send(1, 3);
    mem_flush(3, STATUS_OK, "warm");
    event_quiet();
    check_ring_settled("start");

    // Refuse one slot, with a fill error beside it
    registers.read_ok(REG_EVENTS_LOST, lost_before);
    total = memory.errors.size() + 2;
    fail_record_read(filled, 2, 300);
    slots = '{fail_event_slot(2, 1, 2, EVENT_ERROR_DELAY)};
    event_send(2);
    expect_mem_errors(total, "one refused slot");
    event_quiet();
    check_event_slots("one refused slot", slots, '{1}, lost_before, 1);
    check_mem_status("one refused slot");

    // Refuse a slot and its first rewrite
    // The second rewrite waits for a new event, which the last group brings if the first did not.
    registers.read_ok(REG_EVENTS_LOST, lost_before);
    total = memory.errors.size() + 2;
    slots = '{fail_event_slot(1, 2, 3, EVENT_ERROR_DELAY)};
    event_send(3);
    expect_mem_errors(total, "refused rewrite");
    event_quiet();
    if (!memory.evt_answered_at.exists(slots[0])) begin
      longint slot;
      read_event_producer(slot);
      $display("[%0d] refused rewrite: slot %0d waits for a new event, EVT_PROD at slot %0d",
               tb_top_pkg::cycle, slots[0], slot);
      if (slot != slots[0])
        fail($sformatf("refused rewrite: EVT_PROD at slot %0d, expected it to stop at slot %0d",
                       slot, slots[0]));
    end
    event_send(4);
    event_quiet();
    check_event_slots("refused rewrite", slots, '{2}, lost_before, 1);
    check_mem_status("refused rewrite");

    // Refuse a slot and its first rewrite early in a burst, so that a later event of the burst
    // brings the second rewrite
    registers.read_ok(REG_EVENTS_LOST, lost_before);
    total = memory.errors.size() + 2;
    slots = '{fail_event_slot(1, 2, 2, 20)};
    event_send(10);
    expect_mem_errors(total, "refused rewrite in a burst");
    event_quiet();
    $display("[%0d] refused rewrite in a burst: slot %0d %s", tb_top_pkg::cycle, slots[0],
             memory.evt_answered_at.exists(slots[0]) ? "written within the burst" :
             "waits for the next event");
    event_send(11);
    event_quiet();
    check_event_slots("refused rewrite in a burst", slots, '{2}, lost_before, 0);
    check_mem_status("refused rewrite in a burst");

    // Refuse two slots with records between them, and fail a fill
    registers.read_ok(REG_EVENTS_LOST, lost_before);
    total = memory.errors.size() + 3;
    fail_record_read(filled, 3, 300);
    slots = '{fail_event_slot(1, 1, 2, EVENT_ERROR_DELAY), fail_event_slot(4, 1, 3, 20)};
    event_send(5);
    expect_mem_errors(total, "two refused slots");
    event_quiet();
    check_event_slots("two refused slots", slots, '{1, 1}, lost_before, 3);
    check_mem_status("two refused slots");
    mem_always_refused();
  endtask

  // A slot that memory always refuses, while traffic and commands go on and the ring fills
  task automatic mem_always_refused();
    byte unsigned record[128];
    logic [31:0] lost_before;
    logic [31:0] lost;
    longint unsigned reported;
    longint slot;
    longint producer;
    int size;
    int raised;
    int kept;
    int writes;
    int first;
    size = 1 << driver.evt_log2;
    registers.read_ok(REG_EVENTS_LOST, lost_before);
    raised = model.events.size();
    slot = fail_event_slot(0, -1, 2, 0);
    event_send(6);
    command_record(OP_NOP, 3, 0, record);
    mem_command("NOP beside the refused slot", record, STATUS_OK);
    command_record(OP_STATS_READ, 4, 0, record);
    record[CMD_OFF_FLAGS] = 1 << CMD_FLAG_BY_TENANT;
    mem_command("STATS_READ beside the refused slot", record, STATUS_OK);
    mem_send(7, 3);
    event_quiet();

    // Check that EVT_PROD stops at the slot and the ring fills behind it
    raised = model.events.size() - raised;
    read_event_producer(producer);
    registers.read_ok(REG_EVENTS_LOST, lost);
    kept = 0;
    for (longint later = slot + 1; later < slot + size; later++)
      if (memory.evt_answered_at.exists(later)) kept++;
    writes = memory.evt_writes.exists(slot) ? memory.evt_writes[slot] : 0;
    $display("[%0d] refused slot %0d: EVT_PROD at slot %0d, %0d events raised, %0d kept behind it, slot written %0d times, EVENTS_LOST %0d",
             tb_top_pkg::cycle, slot, producer, raised, kept, writes, lost);
    if (producer != slot)
      fail($sformatf("always refused: EVT_PROD at slot %0d, expected it to stop at slot %0d", producer,
                     slot));
    if (raised < size + 4)
      fail($sformatf("always refused: only %0d events raised, too few to fill a ring of %0d", raised,
                     size));
    if (kept != size - 1)
      fail($sformatf("always refused: %0d records kept behind the slot, expected %0d", kept, size - 1));
    if (lost - lost_before != raised - kept)
      fail($sformatf("always refused: EVENTS_LOST rose by %0d, expected %0d (%0d raised, %0d kept)",
                     lost - lost_before, raised - kept, raised, kept));
    if (writes < 2 || writes > 2 + raised)
      fail($sformatf("always refused: slot %0d written %0d times for %0d events", slot, writes, raised));
    if (memory.evt_answered_at.exists(slot)) fail("always refused: the slot was answered OKAY");
    check_mem_status("always refused");

    // Take the slot again, so that the next event has it written
    memory.clear_errors();
    event_send(8);
    event_quiet();
    if (!memory.evt_answered_at.exists(slot)) begin
      fail($sformatf("recovered: slot %0d is not written once memory takes it", slot));
    end else begin
      event_c item;
      item = record_in_slot(slot);
      if (item == null || item.kind != EVT_EVENTS_LOST || item.count < 1)
        fail($sformatf("recovered: slot %0d holds %s, expected an EVENTS_LOST record", slot,
                       item == null ? "nothing taken" : item.text()));
    end
    check_ring_settled("recovered");

    // Check that the first record with room reports every loss not yet reported
    registers.read_ok(REG_EVENTS_LOST, lost);
    reported = lost_reported();
    first = driver.events.size();
    event_send(9);
    event_quiet();
    $display("[%0d] room again: EVENTS_LOST %0d, %0d reported before", tb_top_pkg::cycle, lost, reported);
    if (lost > reported) begin
      if (first >= driver.events.size())
        fail("room again: no record follows");
      else if (driver.events[first].kind != EVT_EVENTS_LOST || driver.events[first].count != lost - reported)
        fail($sformatf("room again: first record %s, expected EVENTS_LOST of %0d",
                       driver.events[first].text(), lost - reported));
    end
    check_ring_settled("room again");
  endtask

  // Lease writes seen by an SA's record
  function automatic string lease_list(int sa);
    string text;
    text = "";
    if (memory.lease_values.exists(sa))
      foreach (memory.lease_values[sa][i]) text = {text, $sformatf(" %0d", memory.lease_values[sa][i])};
    return text == "" ? " none" : text;
  endfunction

  function automatic void check_leases(string step, int sa, longint unsigned expected[$]);
    longint unsigned seen[$];
    if (memory.lease_values.exists(sa)) seen = memory.lease_values[sa];
    $display("[%0d] %s: lease writes to SA %0d:%s", tb_top_pkg::cycle, step, sa, lease_list(sa));
    if (seen != expected)
      fail($sformatf("%s: lease writes to SA %0d were%s, expected %0d", step, sa, lease_list(sa),
                     expected.size()));
  endfunction

  // Refills of an inbound SA by commands, and SA_ADD over an invalid record with an old lease
  task automatic lease_unusable();
    sa_c inbound;
    sa_c added;
    longint unsigned none[$];
    longint unsigned base;
    int errors_before;
    bit with_errors;
    with_errors = test_name == "lease_unusable_error";
    inbound = victim(9);
    added = scenario_sa(7, 1);
    errors_before = memory.errors.size();

    // Fill the inbound SA, flush it and refill it by STATS_READ and SA_DELETE
    mem_send(1, 6);
    store_records(inbound);
    if (with_errors)
      memory.fail_writes(record_address(9), record_address(9) + CTX_RECORD_BYTES, STROBES_PARTIAL, -1,
                         2, 400);
    mem_stats_read(inbound, "inbound SA after FLUSH");
    cycles(2000);
    check_leases("STATS_READ of the inbound SA", 9, none);
    mem_send(2, 6);
    store_records(inbound);
    mem_sa_delete(inbound, "inbound SA after FLUSH");
    cycles(2000);
    check_leases("SA_DELETE of the inbound SA", 9, none);
    memory.clear_errors();

    // Add an outbound SA over a record that another tenant left invalid with lease 1,000
    base = record_address(7);
    memory.write8(base + RECORD_VALID, 0);
    memory.write8(base + RECORD_TENANT, 3);
    driver.set_seq_lease(7, 1000);
    if (with_errors)
      memory.fail_writes(base, base + CTX_RECORD_BYTES, STROBES_PARTIAL, -1, 2, 400, 1 + memory.seq_lease);
    mem_sa_add(added, "outbound SA over an invalid record");
    cycles(2000);
    check_leases("SA_ADD over an invalid record", 7, '{1 + memory.seq_lease});
    mem_send(3, 44);
    memory.clear_errors();
    if (added.sent_packets != 3 || added.expired)
      fail($sformatf("SA 7 sent %0d of 3 packets after its SA_ADD", added.sent_packets));
    if (memory.errors.size() != errors_before)
      fail($sformatf("%0d error responses answered, on lease writes that no fill should have made",
                     memory.errors.size() - errors_before));
  endtask

  task automatic wait_idle(string step);
    logic [31:0] status;
    longint start;
    start = tb_top_pkg::cycle;
    do begin
      registers.read_ok(REG_STATUS, status);
      if (!status[0]) cycles(16);
    end while (!status[0] && tb_top_pkg::cycle - start < 50000);
    if (!status[0]) fail($sformatf("%s: STATUS.IDLE stays clear", step));
  endtask

  // Push a group without waiting for it
  task automatic push_group(int group);
    int count;
    count = 0;
    foreach (scenario.frames[i]) begin
      if (scenario.frames[i].mem_group != group) continue;
      push(scenario.frames[i]);
      count++;
    end
    if (count == 0) fail($sformatf("group %0d has no frames", group));
  endtask

  // SA_UPDATE with a hard limit of 40 packets meets the packets a fill releases
  task automatic update_round(int round, int offset, output bit passed);
    sa_c sa;
    sa_c update;
    byte unsigned record[128];
    string name;
    int base;
    int expected;
    int fills;
    int left;
    longint unsigned counted;
    passed = 1;
    sa = victim(round + 1);
    update = scenario_sa(round + 1, UPDATE_PHASE);
    base = 10 * round;
    name = $sformatf("SA %0d, update %0d cycles after the misses", sa.index, offset);

    // Warm the SA and flush it
    mem_send(base + 1, sa.tenant);
    wait_idle(name);
    mem_flush(sa.tenant, STATUS_OK, name);
    model.record_stored(sa.index);

    // Four frames miss, and the update and six more frames follow the fill read by offset cycles
    fills = memory.fill_reads.exists(sa.index) ? memory.fill_reads[sa.index] : 0;
    push_group(base + 2);
    while ((memory.fill_reads.exists(sa.index) ? memory.fill_reads[sa.index] : 0) == fills) cycles(1);
    cycles(offset);
    update_record(sa, record);
    expected = model.command_status(record);
    model.update_state[sa.index] = 1;
    fork
      mem_command({name, ": SA_UPDATE"}, record, expected);
      push_group(base + 3);
    join
    void'(model.sa_update(update, sa.tenant));
    model.update_state[sa.index] = 2;

    // Every one of the 30 frames after the completion passes the limit
    mem_send(base + 4, sa.tenant);
    left = 0;
    foreach (scenario.frames[i])
      if (scenario.frames[i].mem_group == base + 4 && board.first_beat.exists(i)) left++;
    $display("[%0d] %s: %0d of the 30 frames after the completion left", tb_top_pkg::cycle, name, left);
    if (left != 30) begin
      fail($sformatf("%s: %0d of the 30 frames after the completion left, all expected under the new limit of 40",
                     name, left));
      passed = 0;
    end
    mem_flush(sa.tenant, STATUS_OK, name);
    counted = memory.read64(record_address(sa.index) + RECORD_LIFE_PACKETS);
    $display("[%0d] %s: record counts %0d packets, %0d counted by the model since the completion",
             tb_top_pkg::cycle, name, counted, sa.life_packets);
    if (counted < sa.life_packets || counted > sa.life_packets + 10) begin
      passed = 0;
      fail($sformatf("%s: record counts %0d packets, expected %0d to %0d since the update", name,
                     counted, sa.life_packets, sa.life_packets + 10));
    end
  endtask

  // Stop a sweep at its first failing round, whose lost frames would hold up every later one
  task automatic update_lifetime();
    int offsets[$];
    bit passed;
    if (test_name == "update_lifetime") offsets = '{16, 31, 46, 61};
    else if (test_name == "update_lifetime_sweep") for (int offset = 0; offset < 64; offset++) offsets.push_back(offset);
    else repeat (12) offsets.push_back($urandom_range(64, 0));
    foreach (offsets[round]) begin
      update_round(round, offsets[round], passed);
      if (!passed && test_name == "update_lifetime_sweep") break;
    end
  endtask

  // Overlapping tenant ranges
  // A FLUSH of an idle tenant needs a few record writes and at most a fill in flight, so a FLUSH
  // that takes longer than this on 600-cycle memory has lost track of a packet or a fill.
  localparam int OVERLAP_FLUSH_BOUND = 20000;
  localparam int OVERLAP_GAP = 2000;
  localparam int OVERLAP_SETTLE = 60000;
  localparam int RECORD_KEY = 64;
  localparam int RECORD_LIFE_BYTES = 480;
  localparam int RECORD_WINDOW_TOP = 512;
  localparam int RECORD_STATS = 704;
  localparam int RECORD_DEFINED = 816;
  longint unsigned overlap_counts[string][14];
  int overlap_status[int];
  byte unsigned overlap_snapshot[int][CTX_RECORD_BYTES];

  // Read the counters and statuses that the generator expects
  task automatic overlap_load();
    int fd;
    string tag;
    fd = $fopen({case_path, ".outcomes"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s.outcomes", case_path));
      return;
    end
    while ($fscanf(fd, "%s", tag) == 1) begin
      if (tag == "counters") begin
        int group;
        int tenant;
        int dir;
        string key;
        void'($fscanf(fd, "%d %d %d", group, tenant, dir));
        key = $sformatf("%0d %0d %0d", group, tenant, dir);
        for (int i = 0; i < 14; i++) void'($fscanf(fd, "%d", overlap_counts[key][i]));
      end else if (tag == "status") begin
        int number;
        int status;
        void'($fscanf(fd, "%d %d", number, status));
        overlap_status[number] = status;
      end else begin
        fail($sformatf("%s.outcomes: unknown line %s", case_path, tag));
        break;
      end
    end
    $fclose(fd);
  endtask

  function automatic longint unsigned overlap_expected(int group, int tenant, int dir, int index);
    string key;
    key = $sformatf("%0d %0d %0d", group, tenant, dir);
    return overlap_counts.exists(key) ? overlap_counts[key][index] : 0;
  endfunction

  function automatic int overlap_group_size(int group);
    int count;
    count = 0;
    foreach (scenario.frames[i]) if (scenario.frames[i].mem_group == group) count++;
    return count;
  endfunction

  // Wait for a group's frames, then hold every tenant counter to the model and the generator
  task automatic overlap_settle(int group);
    longint start;
    bit equal;
    string difference;
    foreach (scenario.frames[i])
      if (scenario.frames[i].mem_group == group) while (!scenario.frames[i].accepted) cycles(1);
    foreach (model.tenants[tenant])
      for (int dir = 0; dir < 2; dir++)
        for (int i = 0; i < 14; i++)
          if (model.tenant_counter(tenant, dir, i) != overlap_expected(group, tenant, dir, i))
            fail($sformatf("group %0d: model counts %0d for tenant %0d dir %0d counter %0d, the generator %0d",
                           group, model.tenant_counter(tenant, dir, i), tenant, dir, i,
                           overlap_expected(group, tenant, dir, i)));
    start = tb_top_pkg::cycle;
    do begin
      int pending;
      do begin
        pending = 0;
        foreach (model.tenants[tenant]) pending += tenant_pending(tenant);
        if (pending > 0) cycles(64);
      end while (pending > 0 && tb_top_pkg::cycle - start < OVERLAP_SETTLE);
      equal = 1;
      difference = "";
      foreach (model.tenants[tenant]) begin
        for (int dir = 0; dir < 2; dir++) begin
          int status;
          longint unsigned counters[14];
          driver.stats_read(1, tenant, 0, dir, status, counters);
          if (status != STATUS_OK) fail($sformatf("STATS_READ tenant %0d: status %0d", tenant, status));
          foreach (counters[i]) begin
            if (counters[i] != overlap_expected(group, tenant, dir, i)) begin
              equal = 0;
              difference = {difference, $sformatf(", tenant %0d dir %0d counter %0d is %0d, expected %0d",
                                                  tenant, dir, i, counters[i],
                                                  overlap_expected(group, tenant, dir, i))};
            end
          end
        end
      end
      if (!equal) cycles(500);
    end while (!equal && tb_top_pkg::cycle - start < OVERLAP_SETTLE);
    if (!equal) begin
      fail($sformatf("group %0d does not settle%s", group, difference));
      board.show_waiting(8);
    end else begin
      $display("[%0d] group %0d settled: %0d frames, every tenant counter as expected",
               tb_top_pkg::cycle, group, overlap_group_size(group));
    end
  endtask

  task automatic overlap_send(int group);
    push_group(group);
    overlap_settle(group);
  endtask

  // End the run when a FLUSH misses the bound, because its completion would land in a later slot
  task automatic overlap_flush(int tenant, string step);
    int status;
    int saved;
    longint start;
    logic [31:0] engine_status;
    saved = driver.timeout_cycles;
    driver.timeout_cycles = OVERLAP_FLUSH_BOUND;
    start = tb_top_pkg::cycle;
    driver.flush(tenant, status);
    driver.timeout_cycles = saved;
    $display("[%0d] %s: FLUSH of tenant %0d completed in %0d cycles with status %0d", tb_top_pkg::cycle,
             step, tenant, tb_top_pkg::cycle - start, status);
    if (tb_top_pkg::cycle - start >= OVERLAP_FLUSH_BOUND) begin
      registers.read_ok(REG_STATUS, engine_status);
      fail($sformatf("%s: FLUSH of tenant %0d has no completion after %0d cycles, STATUS %h", step,
                     tenant, tb_top_pkg::cycle - start, engine_status));
      board.show_waiting(8);
      finish();
    end
    if (status != STATUS_OK) fail($sformatf("%s: FLUSH of tenant %0d status %0d", step, tenant, status));
    foreach (model.sas[index]) if (model.sas[index].tenant == tenant) model.record_stored(index);
  endtask

  function automatic byte unsigned record_byte(int index, int offset);
    return memory.read8(record_address(index) + offset);
  endfunction

  function automatic void overlap_store(int index);
    for (int i = 0; i < CTX_RECORD_BYTES; i++) overlap_snapshot[index][i] = record_byte(index, i);
  endfunction

  // Compare a record with its snapshot, the settings only or with the counters and window too
  // The lease is left out, because a fill for the owner may move it on while the line is cached.
  function automatic void overlap_unchanged(int index, bit with_state, string step);
    for (int i = 0; i < (with_state ? RECORD_DEFINED : RECORD_LIFE_BYTES); i++) begin
      if (i >= 24 && i < 32) continue;
      if (i >= CTX_OFF_SEQ_LEASE && i < CTX_OFF_SEQ_LEASE + 8) continue;
      if (record_byte(index, i) != overlap_snapshot[index][i]) begin
        fail($sformatf("%s: record of SA %0d byte %0d is %h, was %h", step, index, i,
                       record_byte(index, i), overlap_snapshot[index][i]));
        return;
      end
    end
    $display("[%0d] %s: record of SA %0d unchanged", tb_top_pkg::cycle, step, index);
  endfunction

  // A written-back record holds the generator's key, the model's counters and the next number
  function automatic void overlap_written_back(sa_c sa, bit with_lease, string step);
    bit short_key;
    byte unsigned flags;
    longint unsigned stored;
    string difference;
    flags = record_byte(sa.index, RECORD_FLAGS);
    short_key = sa.suite inside {0, 2};
    for (int i = 0; i < 32; i++) begin
      byte unsigned expected;
      expected = short_key ? (i < 16 ? sa.key[16+i] : 8'h00) : sa.key[i];
      if (record_byte(sa.index, RECORD_KEY + i) != expected && difference == "")
        difference = $sformatf("key byte %0d is %h, expected %h", i, record_byte(sa.index, RECORD_KEY + i),
                               expected);
    end
    if (record_byte(sa.index, RECORD_TENANT) != sa.tenant || record_byte(sa.index, RECORD_VALID) == 0 ||
        flags[RECORD_FLAG_DELETED])
      difference = $sformatf("valid %0d, tenant %0d, flags %h", record_byte(sa.index, RECORD_VALID),
                             record_byte(sa.index, RECORD_TENANT), record_byte(sa.index, RECORD_FLAGS));
    for (int i = 0; i < 14; i++) begin
      stored = memory.read64(record_address(sa.index) + RECORD_STATS + 8 * i);
      if (stored != model.sa_counter(sa, i) && difference == "")
        difference = $sformatf("counter %0d is %0d, expected %0d", i, stored, model.sa_counter(sa, i));
    end
    stored = memory.read64(record_address(sa.index) + RECORD_LIFE_PACKETS);
    if (stored != sa.life_packets && difference == "")
      difference = $sformatf("lifetime count is %0d packets, expected %0d", stored, sa.life_packets);
    if (sa.dir == DIR_OUT && with_lease) begin
      stored = memory.read64(record_address(sa.index) + CTX_OFF_SEQ_LEASE);
      if (stored != sa.next_seq && difference == "")
        difference = $sformatf("next sequence number is %0d, expected %0d", stored, sa.next_seq);
    end
    if (sa.dir == DIR_IN) begin
      stored = memory.read64(record_address(sa.index) + RECORD_WINDOW_TOP);
      if (stored != sa.top && difference == "")
        difference = $sformatf("window top is %0d, expected %0d", stored, sa.top);
    end
    if (difference != "") fail($sformatf("%s: record of SA %0d: %s", step, sa.index, difference));
    else $display("[%0d] %s: record of SA %0d holds its key, counters and numbers", tb_top_pkg::cycle,
                  step, sa.index);
  endfunction

  // A command of tenant 30 on tenant 31's SA, with the generator's status
  task automatic overlap_foreign_command(sa_c shared);
    byte unsigned record[128];
    string name;
    if (test_name == "overlap_stats_read") begin
      command_record(OP_STATS_READ, 30, shared.index, record);
      name = "STATS_READ of SA 1060 by tenant 30";
    end else if (test_name == "overlap_update") begin
      update_record(shared, record);
      record[CMD_OFF_TENANT] = 30;
      name = "SA_UPDATE of SA 1060 by tenant 30";
    end else begin
      command_record(OP_SA_DELETE, 30, shared.index, record);
      name = "SA_DELETE of SA 1060 by tenant 30";
    end
    if (model.command_status(record) != overlap_status[0])
      fail($sformatf("%s: model expects status %0d, the generator %0d", name, model.command_status(record),
                     overlap_status[0]));
    mem_command(name, record, overlap_status[0]);
  endtask

  // Tenant 31 owns SA 1060 inside tenant 30's range, and tenant 30 touches it
  task automatic overlap_directed();
    sa_c shared;
    sa_c inbound;
    bit flush_test;
    shared = victim(1060);
    flush_test = test_name inside {"overlap_flush_other", "overlap_flush_owner"};

    // Warm the SA and write it back
    overlap_send(1);
    overlap_flush(31, "warm-up");
    overlap_store(shared.index);
    overlap_written_back(shared, 1, "after the warm-up FLUSH");
    if (test_name == "overlap_inbound") begin
      inbound = victim(1070);
      overlap_store(inbound.index);
      overlap_written_back(inbound, 1, "after the warm-up FLUSH");
    end

    // Tenant 30 on the line that memory holds
    if (test_name inside {"overlap_stats_read", "overlap_update", "overlap_delete"}) begin
      overlap_foreign_command(shared);
      cycles(OVERLAP_GAP);
      overlap_settle(2);
    end else if (test_name == "overlap_frame") begin
      push_group(2);
      foreach (scenario.frames[i]) if (scenario.frames[i].mem_group == 2) while (!scenario.frames[i].accepted) cycles(1);
      cycles(OVERLAP_GAP);
      overlap_settle(2);
    end else begin
      overlap_send(2);
    end
    overlap_unchanged(shared.index, test_name inside {"overlap_frame", "overlap_stats_read", "overlap_update",
                                                      "overlap_delete"}, "after tenant 30's step");

    // FLUSH of either tenant once the engine is idle
    if (flush_test) begin
      wait_idle("before the FLUSH");
      overlap_flush(test_name == "overlap_flush_other" ? 30 : 31, "idle engine");
      wait_idle("after the FLUSH");
      if (test_name == "overlap_flush_owner") overlap_written_back(shared, 1, "after the FLUSH of tenant 31");
    end
    if (test_name == "overlap_inbound") begin
      overlap_flush(31, "after the mix");
      overlap_unchanged(shared.index, 0, "after the mix");
      overlap_unchanged(inbound.index, 0, "after the mix");
      overlap_written_back(shared, 1, "after the mix");
      overlap_written_back(inbound, 1, "after the mix");
    end

    // Tenant 31 goes on, then its records are written back once more
    overlap_send(3);
    overlap_flush(31, "end");
    overlap_unchanged(shared.index, 0, "end");
    overlap_written_back(shared, 1, "end");
    if (test_name == "overlap_inbound") begin
      overlap_unchanged(inbound.index, 0, "end");
      overlap_written_back(inbound, 1, "end");
    end
  endtask

  // A command of the random test, issued beside the frames of its group
  task automatic overlap_random_command(int number);
    command_c command;
    int status;
    int expected;
    longint unsigned counters[14];
    byte unsigned record[128];
    command = scenario.commands[number];
    if (command.kind == "OVERLAP_FLUSH") begin
      overlap_flush(command.tenant, $sformatf("command %0d", number));
      foreach (model.sas[index])
        if (model.sas[index].tenant == command.tenant)
          overlap_written_back(model.sas[index], 0, $sformatf("FLUSH of tenant %0d", command.tenant));
      return;
    end
    command_record(OP_STATS_READ, command.tenant, command.sa, record);
    expected = model.command_status(record);
    if (expected != overlap_status[number])
      fail($sformatf("command %0d: model expects status %0d, the generator %0d", number, expected,
                     overlap_status[number]));
    driver.stats_read(0, command.tenant, command.sa, model.sas[command.sa].dir, status, counters);
    $display("[%0d] STATS_READ of SA %0d by tenant %0d: status %0d, expected %0d", tb_top_pkg::cycle,
             command.sa, command.tenant, status, overlap_status[number]);
    if (status != overlap_status[number])
      fail($sformatf("STATS_READ of SA %0d by tenant %0d: status %0d, expected %0d", command.sa,
                     command.tenant, status, overlap_status[number]));
    else if (status == STATUS_OK)
      foreach (counters[i])
        if (counters[i] != model.sa_counter(model.sas[command.sa], i))
          fail($sformatf("STATS_READ of SA %0d by tenant %0d: counter %0d is %0d, expected %0d",
                         command.sa, command.tenant, i, counters[i],
                         model.sa_counter(model.sas[command.sa], i)));
  endtask

  task automatic overlap_random();
    int groups;
    groups = 0;
    foreach (scenario.frames[i]) if (scenario.frames[i].mem_group > groups) groups = scenario.frames[i].mem_group;
    for (int group = 1; group <= groups; group++) begin
      fork
        push_group(group);
        foreach (scenario.commands[number])
          if (scenario.frames[scenario.commands[number].after_frame].mem_group == group)
            overlap_random_command(number);
      join
      overlap_settle(group);
    end
  endtask

  task automatic drive_mem_error();
    logic [31:0] status;
    registers.read_ok(REG_STATUS, status);
    if (status[2]) fail("STATUS.MEM_ERROR is set before any error response");
    fork
      watch_mem_errors();
      mem_background();
    join_none
    case (test_name)
      "mem_error_fill": mem_error_fill();
      "mem_error_command": mem_error_command();
      "mem_error_writes": mem_error_writes();
      "mem_error_lease": mem_error_lease();
      "mem_error_writeback": mem_error_writeback();
      "mem_error_delete_wb": mem_error_delete_wb();
      "mem_error_lease_evict": mem_error_lease_evict();
      "mem_error_events": mem_error_events();
      "lease_unusable", "lease_unusable_error": lease_unusable();
      "update_lifetime", "update_lifetime_random", "update_lifetime_sweep": update_lifetime();
      "overlap_frame", "overlap_stats_read", "overlap_update", "overlap_delete", "overlap_slow_fill",
          "overlap_flush_other", "overlap_flush_owner", "overlap_inbound": overlap_directed();
      "overlap_random": overlap_random();
      default: fail($sformatf("no steps for %s", test_name));
    endcase
    $display("[%0d] steps done, %0d error responses answered", tb_top_pkg::cycle,
             memory.errors.size());
    mem_background_fast = 1;
    wait (mem_background_done);
    foreach (memory.error_rules[i])
      if (memory.error_rules[i].count > 0)
        fail($sformatf("no access met the error rule for %h", memory.error_rules[i].low));
    memory.clear_errors();
    registers.read_ok(REG_STATUS, status);
    if (status[2]) fail("STATUS.MEM_ERROR is set after every error was cleared");
  endtask

  // Pass the fairness window count and the suite on to the generator
  function automatic string generator_windows();
    int windows;
    string suite;
    string options;
    options = "";
    if ($value$plusargs("windows=%d", windows)) options = $sformatf(" --windows %0d", windows);
    if ($value$plusargs("suite=%s", suite)) options = {options, " --suite ", suite};
    return options;
  endfunction

  // Group the frames by SA in input order and read the outbound keystream blocks
  task automatic prepare_fates();
    longint keys[$];
    string path;
    int fd;
    foreach (scenario.sas[i]) if (scenario.sas[i].dir == DIR_OUT) spi_sa[scenario.sas[i].spi] = scenario.sas[i].index;
    foreach (scenario.frames[i]) begin
      longint key;
      key = fate_key(i);
      if (!fate_stop.exists(key)) keys.push_back(key);
      fate_stop[key] = 0;
    end
    foreach (keys[k]) begin
      fate_next[keys[k]] = fate_order.size();
      foreach (scenario.frames[i]) if (fate_key(i) == keys[k]) fate_order.push_back(i);
      fate_stop[keys[k]] = fate_order.size();
    end

    path = $sformatf("%s.keystream", case_path);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", path));
      return;
    end
    while (!$feof(fd)) begin
      string word;
      int sa;
      longint seq;
      logic [127:0] block;
      if ($fscanf(fd, "%s %d %d %h\n", word, sa, seq, block) == 4)
        keystream[(longint'(sa) << 32) | seq] = block;
    end
    $fclose(fd);
    $display("[%0d] frame fates: %0d frames on %0d SAs, %0d keystream blocks", tb_top_pkg::cycle,
             fate_order.size(), keys.size(), keystream.size());
  endtask

  // Identify every egress frame from the cycle after the frames are grouped
  task automatic watch_egress();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (net_out.tvalid && net_out.tready)
        egress_capture(DIR_OUT, net_out.tdata, net_out.tuser, net_out.tlast);
      if (host_out.tvalid && host_out.tready)
        egress_capture(DIR_IN, host_out.tdata, host_out.tuser, host_out.tlast);
    end
  endtask

  function automatic longint fate_key(int index);
    frame_c frame;
    frame = scenario.frames[index];
    if (frame.port == PORT_HOST_IN) return frame.sa;
    return INBOUND_KEY + model.spi_table[spi_key(frame.tenant, frame.spi)];
  endfunction

  // Bytes 48 to 63 of the inner packet of an input frame
  function automatic logic [127:0] input_block(int index);
    frame_c frame;
    logic [127:0] block;
    frame = scenario.frames[index];
    for (int b = 0; b < FINGERPRINT_BYTES; b++)
      block[127-8*b-:8] = frame.port == PORT_HOST_IN ? frame.data[FINGERPRINT_INPUT+b] :
          frame.expected[FINGERPRINT_INPUT+b];
    return block;
  endfunction

  // Keep the first two beats of a frame, name its input frame, and stamp its tlast
  function automatic void egress_capture(int dir, logic [511:0] data, logic [31:0] user, logic last);
    int beat;
    beat = egress_beat[dir];
    if (beat * 64 < HEAD_BYTES)
      for (int i = 0; i < 64; i++) egress_head[dir][64*beat+i] = data[8*i+:8];
    if (beat == 1) egress_index[dir] = egress_identify(dir, user);
    if (!last) begin
      egress_beat[dir]++;
      return;
    end
    if (beat == 0) fail($sformatf("%s egress: a one-beat frame cannot be identified", dir ? "host" : "network"));
    if (egress_index[dir] >= 0) left_at[egress_index[dir]] = tb_top_pkg::cycle;
    egress_beat[dir] = 0;
    egress_index[dir] = -1;
  endfunction

  // Find the input frame that an egress frame carries; the frames of its SA passed over were refused
  function automatic int egress_identify(int dir, logic [31:0] user);
    logic [127:0] seen;
    longint key;
    for (int b = 0; b < FINGERPRINT_BYTES; b++)
      seen[127-8*b-:8] = egress_head[dir][(dir ? FINGERPRINT_INPUT : FINGERPRINT_ESP)+b];

    // Undo the encryption with the keystream of the frame's own sequence number
    if (dir == DIR_OUT) begin
      longint unsigned spi;
      longint unsigned seq;
      spi = {egress_head[dir][34], egress_head[dir][35], egress_head[dir][36], egress_head[dir][37]};
      seq = {egress_head[dir][38], egress_head[dir][39], egress_head[dir][40], egress_head[dir][41]};
      if (!spi_sa.exists(spi) || !keystream.exists((spi_sa[spi] << 32) | seq)) begin
        fail($sformatf("network egress: SPI %08x sequence %0d has no keystream block", spi, seq));
        return -1;
      end
      key = spi_sa[spi];
      seen ^= keystream[(key << 32) | seq];
    end else begin
      key = INBOUND_KEY + user[18:5];
    end

    if (!fate_next.exists(key)) begin
      fail($sformatf("%s egress: frame of unknown SA %0d", dir ? "host" : "network", key % INBOUND_KEY));
      return -1;
    end
    while (fate_next[key] < fate_stop[key]) begin
      int index;
      index = fate_order[fate_next[key]];
      fate_next[key]++;
      if (input_block(index) == seen) return index;
      if (!scenario.frames[index].accepted) break;
      refused[index] = 1;
    end
    fail($sformatf("%s egress: no input frame of SA %0d matches the frame that left", dir ? "host" : "network",
                   key % INBOUND_KEY));
    return -1;
  endfunction

  // Check the refusals against the counters, then give each tenant's fewest frames inside per window
  task automatic report_backlog(int dir, fairness_meter_c counted, ingress_driver_c port);
    int refused_by[int];
    longint unsigned buf_full;
    int refused_total;
    int status;
    longint unsigned counters[14];

    // Frames of an SA after its last one out were refused
    foreach (fate_next[key]) begin
      if ((key >= INBOUND_KEY) != dir) continue;
      for (int next = fate_next[key]; next < fate_stop[key]; next++)
        if (scenario.frames[fate_order[next]].accepted) refused[fate_order[next]] = 1;
    end

    // Compare with the tenant counters and the BUF_FULL counter
    refused_total = 0;
    foreach (scenario.frames[i]) begin
      frame_c frame;
      frame = scenario.frames[i];
      if ((frame.port == PORT_NET_IN) != dir || !frame.accepted) continue;
      if (!refused_by.exists(frame.tenant)) refused_by[frame.tenant] = 0;
      if (refused.exists(i)) begin
        refused_by[frame.tenant]++;
        refused_total++;
      end else if (!left_at.exists(i)) begin
        fail($sformatf("%s frame %0d was neither refused nor seen leaving", counted.name, i));
      end
    end
    registers.read64((dir ? REG_INGRESS_COUNT_IN : REG_INGRESS_COUNT_OUT) + 8 * INGRESS_BUF_FULL, buf_full);
    $display("%s frame fates: %0d frames refused, BUF_FULL counts %0d", counted.name, refused_total,
             buf_full);
    if (buf_full != refused_total)
      fail($sformatf("%s: %0d frames found refused at egress, BUF_FULL counts %0d", counted.name,
                     refused_total, buf_full));
    foreach (counted.weights[tenant]) begin
      driver.stats_read(1, tenant, 0, dir, status, counters);
      if (status != STATUS_OK) fail($sformatf("STATS_READ tenant %0d: status %0d", tenant, status));
      if (port.accepted_by_tenant[tenant] - refused_by[tenant] != counters[0])
        fail($sformatf("%s tenant %0d: %0d frames taken less %0d refused, but %0d sent", counted.name,
                       tenant, port.accepted_by_tenant[tenant], refused_by[tenant], counters[0]));
    end

    for (int window = 0; window < counted.windows; window++) begin
      longint start;
      longint stop;
      start = counted.window_start + window * counted.WINDOW_CYCLES;
      stop = start + counted.WINDOW_CYCLES;
      $display("%s backlog window %0d:", counted.name, window);
      foreach (counted.weights[tenant]) begin
        longint admitted[$];
        longint left[$];
        int refusals;
        int held;
        int fewest;
        int in_count;
        int out_count;
        refusals = 0;
        foreach (scenario.frames[i]) begin
          frame_c frame;
          frame = scenario.frames[i];
          if ((frame.port == PORT_NET_IN) != dir || frame.tenant != tenant || !frame.accepted) continue;
          if (refused.exists(i)) begin
            if (frame.last_accept >= start && frame.last_accept < stop) refusals++;
            continue;
          end
          admitted.push_back(frame.last_accept);
          if (left_at.exists(i)) left.push_back(left_at[i]);
        end
        admitted.sort();
        left.sort();

        // Walk the window's admissions and departures in time order
        in_count = 0;
        out_count = 0;
        while (in_count < admitted.size() && admitted[in_count] <= start) in_count++;
        while (out_count < left.size() && left[out_count] <= start) out_count++;
        fewest = in_count - out_count;
        while (out_count < left.size() && left[out_count] < stop) begin
          while (in_count < admitted.size() && admitted[in_count] <= left[out_count]) in_count++;
          out_count++;
          held = in_count - out_count;
          if (held < fewest) fewest = held;
        end
        $display("  tenant %0d: %0d frames refused under BUF_FULL, fewest frames inside %0d%s", tenant,
                 refusals, fewest, fewest < 2 ? ", not backlogged throughout" : "");
      end
    end
  endtask

  // Test sequence
  initial begin
    string python;
    string case_name;
    string path;
    int code;
    int latency_min;
    int latency_max;
    int setup_latency;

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
    case_path = path;
    code = $system($sformatf("%s dv/top/gen_traffic.py --scenario %s --seed %0d --out %s%s", python,
                             test_name, seed, path, generator_windows()));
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
    coalescing_set = $value$plusargs("coal_count=%d", coal_count);
    coalescing_set |= $value$plusargs("coal_timer=%d", coal_timer);
    void'($value$plusargs("evt_log2=%d", driver.evt_log2));
    event_order = $test$plusargs("event_order");
    mac_fifo_test = test_name == "cut_through_9216";
    void'($value$plusargs("mac_start_bytes=%d", mac_start_bytes));
    throughput_test = test_name.substr(0, 9) == "throughput";
    two_way = test_name inside {"fairness_two_way", "fairness_two_way_held", "fairness_two_way_sized"};
    watch_refusals = test_name == "fairness_two_way_sized";
    fairness_test = test_name == "fairness_weights" || two_way;
    isolation_test = test_name inside {"isolation_thrash", "isolation_thrash_in", "isolation_miss_storm",
                                       "isolation_miss_storm_deep", "isolation_lease_stall",
                                       "isolation_lease_end", "isolation_overflow",
                                       "isolation_overflow_held", "isolation_lease_queue"};
    if (!$value$plusargs("offered_gbps=%f", offered_gbps)) offered_gbps = 100.0;
    if (!$value$plusargs("target_gbps=%f", target_gbps)) target_gbps = 100.0;
    if (fairness_test) begin
      int windows;
      real egress_gbps;
      if (!$value$plusargs("quantum=%d", quantum)) quantum = 1024;
      if (!$value$plusargs("windows=%d", windows)) windows = 2;
      if (!$value$plusargs("lead_cycles=%d", lead_cycles)) lead_cycles = 32768;
      meter = new(windows);
      meter_in = new(windows);
      meter_in.name = "inbound";
      if ($value$plusargs("egress_gbps=%f", egress_gbps)) begin
        mac_tx.bytes_per_cycle = egress_gbps / 8.0 / CLOCK_GHZ;
        if (two_way) host_rx.bytes_per_cycle = egress_gbps / 8.0 / CLOCK_GHZ;
      end
      foreach (scenario.tenants[i]) begin
        meter.weights[scenario.tenants[i].number] = scenario.tenants[i].weight;
        meter_in.weights[scenario.tenants[i].number] = scenario.tenants[i].weight;
      end
      host_dma.bytes_per_cycle = offered_gbps / 8.0 / CLOCK_GHZ;
      if (two_way) mac_rx.bytes_per_cycle = offered_gbps / 8.0 / CLOCK_GHZ;
    end else if (throughput_test) begin
      host_dma.bytes_per_cycle = offered_gbps / 8.0 / CLOCK_GHZ;
      mac_rx.bytes_per_cycle = offered_gbps / 8.0 / CLOCK_GHZ;
    end else begin
      real host_gbps;
      real net_gbps;
      mac_rx.bytes_per_cycle = test_name == "latency_1500" ? 0.0 : 100.0e9 / 8.0 / 425.0e6;
      if ($value$plusargs("host_gbps=%f", host_gbps))
        host_dma.bytes_per_cycle = host_gbps / 8.0 / CLOCK_GHZ;
      if ($value$plusargs("net_gbps=%f", net_gbps))
        mac_rx.bytes_per_cycle = net_gbps / 8.0 / CLOCK_GHZ;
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
    stepped_test = test_name.substr(0, 8) == "mem_error" ||
        test_name inside {"lease_unusable", "lease_unusable_error", "update_lifetime",
                          "update_lifetime_random", "update_lifetime_sweep"} ||
        test_name.substr(0, 7) == "overlap_";
    if (stepped_test) mem_error_setup();
    if (test_name.substr(0, 7) == "overlap_") overlap_load();
    if (test_name.substr(0, 14) == "isolation_lease") lease_setup();
    // Shorten memory latency for setup
    if ($value$plusargs("setup_latency_max=%d", setup_latency)) begin
      latency_min = memory.latency_min;
      latency_max = memory.latency_max;
      memory.latency_min = setup_latency / 4;
      memory.latency_max = setup_latency;
    end
    bring_up(0);
    if (setup_latency > 0) begin
      memory.latency_min = latency_min;
      memory.latency_max = latency_max;
    end
    slow_writes(1);
    if (scenario.seq_starts.size() > 0) apply_seq_starts();
    if (test_name == "command_status") command_checks();

    if (test_name == "latency_1500") begin
      drive_latency();
    end else if (test_name == "reset_mid_traffic") begin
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
    end else if (isolation_test) begin
      drive_isolation();
    end else if (stepped_test) begin
      drive_mem_error();
    end else if (test_name == "reset_open_frames") begin
      drive_reset_open();
    end else begin
      if (test_name == "buf_full_in") prepare_loose();
      drive_phase(0, 0);
    end

    wait_drained(test_name == "lengths" || test_name == "mixed" ? 2_000_000 : 500_000);
    $display("[%0d] traffic done: %0d frames matched of %0d expected", tb_top_pkg::cycle,
             board.matched, board.expected_total);
    if (board.expected_total > 0 && board.matched == 0) fail("no expected frame left the engine");
    model.summary();
    if (test_name == "latency_1500") report_latency();
    if (mac_fifo_test) report_mac_fifo();
    if (throughput_test) report_throughput();
    if (isolation_test) report_isolation();
    if (test_name == "isolation_lease_end") report_lease_end();
    if (test_name.substr(0, 17) == "isolation_overflow") report_overflow();

    // Read the counters back at the setup latency
    if (setup_latency > 0 && (isolation_test || fairness_test)) begin
      memory.latency_min = setup_latency / 4;
      memory.latency_max = setup_latency;
      slow_writes(0);
    end
    if (fairness_test) begin
      meter.report(quantum);
      fairness_checks(DIR_OUT, meter);
      if (two_way) begin
        meter_in.report(quantum);
        fairness_checks(DIR_IN, meter_in);
      end
      if (watch_refusals) begin
        report_backlog(DIR_OUT, meter, host_dma);
        report_backlog(DIR_IN, meter_in, mac_rx);
      end
    end else begin
      final_checks();
    end
    if (test_name == "buf_full_in") begin
      $display("buf_full_in: %0d of %0d frames of the crowded tenant accepted", loose_accepted[DIR_IN],
               model.loose_count[DIR_IN]);
      if (loose_accepted[DIR_IN] >= model.loose_count[DIR_IN])
        fail("no frame of the crowded tenant was counted under BUF_FULL");
    end
    check_memory_quiet();
    finish();
  end
endmodule
