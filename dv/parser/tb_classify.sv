// Classifier testbench

module tb_classify;

  import mcx_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned PaddedIpEnd = 14 + 20 + 8 + 4;

  typedef struct packed {
    default_e      default_action;
    sa_t           sa_base;
    logic [SA_W:0] sa_count;
  } tenant_model_t;

  logic clk;
  logic rst_n;
  logic event_lost;

  mcx_stored_if s_stored ();
  mcx_tenant_cfg_if s_cfg ();
  mcx_desc_if m_desc ();
  mcx_event_if m_event ();

  mcx_classify dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_stored(s_stored),
      .s_cfg(s_cfg),
      .m_desc(m_desc),
      .m_event(m_event),
      .event_lost(event_lost)
  );

  tenant_model_t tenants                [TENANTS];
  pkt_desc_t     desc_queue             [      $];
  event_t        event_expected         [      $];
  int unsigned   errors;
  int unsigned   cycle;
  int unsigned   descs_seen;
  int unsigned   events_seen;
  int unsigned   events_lost;
  int unsigned   events_predicted;
  int unsigned   descs_sent;
  int unsigned   descs_trimmed;
  int unsigned   descs_fragment_trimmed;
  int unsigned   action_count           [      4];
  int unsigned   desc_stall;
  int unsigned   event_stall;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Reference rules
  function automatic pkt_desc_t model(stored_pkt_t pkt, parse_result_t result,
                                      output bit event_raised);
    pkt_desc_t desc;
    tenant_model_t tenant;
    host_status_e status;
    bit use_default;

    tenant = tenants[pkt.tenant];
    desc = '0;
    desc.pkt = pkt;
    desc.l3 = result.l3;
    desc.l3_offset = result.l3_offset;
    desc.l4_offset = result.l4_offset;
    desc.esp_offset = result.esp_offset;
    desc.payload_offset = result.payload_offset;
    desc.insert_offset = result.insert_offset;
    desc.next_header_offset = result.next_header_offset;
    desc.udp_encap = result.udp_encap;
    desc.fragment = result.fragment;
    desc.route_unread = result.route_unread;
    desc.dst_adjust = result.dst_adjust;
    desc.tenant_default = tenant.default_action;
    desc.frame_length = pkt.length;
    desc.spi = result.spi;
    desc.seq_low = result.seq_low;
    desc.iv = result.iv;
    desc.dst_addr = result.dst_addr;
    desc.dscp = result.dscp;
    desc.ecn = result.ecn;
    desc.ttl = result.ttl;
    desc.action = ACTION_APPLY;
    desc.drop_reason = DROP_NONE;
    desc.host_status = HOST_STATUS_DECRYPTED;
    event_raised = 0;
    use_default = 0;
    status = HOST_STATUS_BYPASS;

    if (result.reason != INGRESS_OK) begin
      desc.action = ACTION_DROP;
      desc.drop_reason = DROP_POLICY;
      desc.host_status = HOST_STATUS_BYPASS;
    end else if (pkt.dir == DIR_OUT) begin
      if (pkt.policy == POLICY_BYPASS) begin
        desc.action = ACTION_BYPASS;
        desc.host_status = HOST_STATUS_BYPASS;
      end else if (pkt.policy != POLICY_APPLY) begin
        desc.action = ACTION_DROP;
        desc.drop_reason = DROP_POLICY;
        desc.host_status = HOST_STATUS_BYPASS;
      end else if (!pkt.sa_valid) begin
        event_raised = 1;
        use_default = 1;
        status = HOST_STATUS_EXC_NULL_SA;
      end else if (result.l3 == L3_NONE) begin
        use_default = 1;
        status = HOST_STATUS_EXC_OUTBOUND;
      end else if (!(int'(pkt.sa) >= int'(tenant.sa_base) &&
                     int'(pkt.sa) < int'(tenant.sa_base) + int'(tenant.sa_count))) begin
        desc.action = ACTION_DROP;
        desc.drop_reason = DROP_OWNERSHIP;
        desc.host_status = HOST_STATUS_BYPASS;
      end
    end else if (!result.esp) begin
      use_default = 1;
      status = result.ike ? HOST_STATUS_EXC_IKE : HOST_STATUS_EXC_NON_ESP;
    end

    if (use_default) begin
      case (tenant.default_action)
        DEFAULT_BYPASS: begin
          desc.action = ACTION_BYPASS;
          desc.host_status = HOST_STATUS_BYPASS;
        end
        DEFAULT_EXCEPTION: begin
          desc.action = ACTION_EXCEPTION;
          desc.host_status = status;
        end
        default: begin
          desc.action = ACTION_DROP;
          desc.drop_reason = DROP_DEFAULT;
          desc.host_status = HOST_STATUS_BYPASS;
        end
      endcase
    end

    // Only packets for a lane lose their Ethernet padding. The frame length stays, because
    // dispatch sends a fragment under a transport SA on unchanged.
    if (desc.action == ACTION_APPLY && result.ip_end < pkt.length) begin
      desc.pkt.length = result.ip_end;
    end
    return desc;
  endfunction

  function automatic event_t event_of(stored_pkt_t pkt, parse_result_t result);
    event_t record;
    record = '0;
    record.kind = EVT_NULL_SA;
    record.tenant = pkt.tenant;
    record.l4_proto = result.l4_proto;
    record.src_port = result.src_port;
    record.dst_port = result.dst_port;
    record.src_addr = result.src_addr;
    record.dst_addr = result.dst_addr;
    record.reason = DROP_NONE;
    return record;
  endfunction

  // Tenant settings, written only while no packet is inside. Valid stays high for a write that
  // follows at once, because Verilator commits two writes of valid in one time step out of order.
  task automatic configure(int unsigned tenant);
    tenant_cfg_t cfg;
    cfg = '0;
    cfg.default_action = default_e'($urandom_range(3));
    cfg.sa_base = SA_W'($urandom_range(0, 16000));
    cfg.sa_count = (SA_W + 1)'($urandom_range(0, 400));
    s_cfg.valid <= 1'b1;
    s_cfg.tenant <= TENANT_W'(tenant);
    s_cfg.cfg <= cfg;
    @(posedge clk);
    tenants[tenant] = '{
        default_action: cfg.default_action,
        sa_base: cfg.sa_base,
        sa_count: cfg.sa_count
    };
  endtask

  task automatic end_configure();
    s_cfg.valid <= 1'b0;
  endtask

  function automatic logic [127:0] random_wide();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic send(stored_pkt_t pkt, parse_result_t result);
    bit event_raised;
    pkt_desc_t expected;

    s_stored.valid <= 1'b1;
    s_stored.pkt <= pkt;
    s_stored.result <= result;
    do @(posedge clk); while (!s_stored.ready);

    expected = model(pkt, result, event_raised);
    desc_queue.push_back(expected);
    descs_sent++;
    if (expected.pkt.length != pkt.length) begin
      descs_trimmed++;
      if (result.fragment) descs_fragment_trimmed++;
    end
    if (event_raised) begin
      events_predicted++;
      event_expected.push_back(event_of(pkt, result));
    end
  endtask

  // Drop valid before a pause, as send leaves it high
  task automatic end_sends();
    s_stored.valid <= 1'b0;
  endtask

  task automatic send_packet();
    stored_pkt_t   pkt;
    parse_result_t result;
    tenant_model_t tenant;

    pkt = stored_pkt_t'({$urandom(), $urandom(), $urandom()});
    pkt.tenant = TENANT_W'($urandom_range(0, 7));
    tenant = tenants[pkt.tenant];
    // Aim half of the SAs at the edges of the tenant's range
    case ($urandom_range(
        3
    ))
      0: pkt.sa = tenant.sa_base;
      1: pkt.sa = SA_W'(tenant.sa_base + tenant.sa_count);
      2: pkt.sa = SA_W'(tenant.sa_base + tenant.sa_count - 1);
      default: pkt.sa = SA_W'($urandom());
    endcase
    result = parse_result_t'({random_wide(), random_wide(), random_wide(), random_wide()});
    result.reason = $urandom_range(9) == 0 ? ingress_reason_e'($urandom_range(1, 6)) : INGRESS_OK;
    result.l3 = l3_e'($urandom_range(2));
    send(pkt, result);
  endtask

  // A minimum frame (IPv4, UDP and 4 payload bytes) padded to 60 bytes, under every action
  task automatic send_padded();
    stored_pkt_t   pkt;
    parse_result_t result;
    tenant_cfg_t   cfg;

    cfg = '0;
    cfg.default_action = DEFAULT_EXCEPTION;
    cfg.sa_base = SA_W'(16);
    cfg.sa_count = (SA_W + 1)'(16);
    s_cfg.valid <= 1'b1;
    s_cfg.tenant <= TENANT_W'(3);
    s_cfg.cfg <= cfg;
    @(posedge clk);
    s_cfg.valid <= 1'b0;
    tenants[3] = '{
        default_action: cfg.default_action,
        sa_base: cfg.sa_base,
        sa_count: cfg.sa_count
    };

    pkt = '0;
    pkt.tenant = TENANT_W'(3);
    pkt.length = pkt_len_t'(MIN_FRAME_BYTES);
    pkt.pages = PAGE_COUNT_W'(1);
    result = '0;
    result.reason = INGRESS_OK;
    result.l3 = L3_IPV4;
    result.l3_offset = offset_t'(14);
    result.l4_offset = offset_t'(34);
    result.insert_offset = offset_t'(34);
    result.next_header_offset = offset_t'(23);
    result.l4_proto = 8'd17;
    result.src_addr = {32'h0a00_0001, 96'h0};
    result.dst_addr = {32'h0a00_0002, 96'h0};
    result.src_port = 16'd1234;
    result.dst_port = 16'd53;
    result.dscp = 6'd46;
    result.ecn = 2'd1;
    result.ttl = 8'd64;
    result.ip_end = pkt_len_t'(PaddedIpEnd);

    // Trim an outbound packet that has its SA
    pkt.dir = DIR_OUT;
    pkt.policy = POLICY_APPLY;
    pkt.sa_valid = 1'b1;
    pkt.sa = SA_W'(20);
    send(pkt, result);

    // Keep bypass, null SA and foreign SA frames whole
    pkt.policy = POLICY_BYPASS;
    send(pkt, result);
    pkt.policy   = POLICY_APPLY;
    pkt.sa_valid = 1'b0;
    send(pkt, result);
    pkt.sa_valid = 1'b1;
    pkt.sa = SA_W'(40);
    send(pkt, result);

    // Send inbound non-ESP to the exception path whole
    pkt.dir = DIR_IN;
    pkt.sa_valid = 1'b0;
    send(pkt, result);

    // Leave an unpadded frame of the same size alone
    pkt.dir = DIR_OUT;
    pkt.sa_valid = 1'b1;
    pkt.sa = SA_W'(16);
    result.ip_end = pkt_len_t'(MIN_FRAME_BYTES);
    send(pkt, result);

    // Trim an IPv4 fragment with MF set and an IPv6 fragment for a lane, keeping the frame length
    // and the tenant default for dispatch. The shortest IPv6 fragment fills a minimum frame, so
    // its frame carries trailing bytes past the IP length instead.
    result.fragment = 1'b1;
    result.ip_end   = pkt_len_t'(PaddedIpEnd);
    result.l4_proto = 8'd17;
    send(pkt, result);
    result.l3 = L3_IPV6;
    result.l4_offset = offset_t'(62);
    result.insert_offset = offset_t'(54);
    result.next_header_offset = offset_t'(20);
    result.l4_proto = 8'd44;
    result.ip_end = pkt_len_t'(14 + 40 + 8 + 8);
    pkt.length = pkt_len_t'(MIN_FRAME_BYTES + 16);
    send(pkt, result);

    // Keep a fragment that takes a default at classification whole
    pkt.sa_valid = 1'b0;
    send(pkt, result);
    pkt.sa_valid = 1'b1;
    pkt.policy   = POLICY_BYPASS;
    send(pkt, result);
    if (descs_fragment_trimmed != 2) begin
      fail($sformatf("%0d padded fragments trimmed, expected 2", descs_fragment_trimmed));
    end
  endtask

  // Output side
  always @(posedge clk) begin
    m_desc.ready  <= $urandom_range(99) >= desc_stall;
    m_event.ready <= $urandom_range(99) >= event_stall;
  end

  always @(posedge clk) begin
    if (rst_n && m_desc.valid && m_desc.ready) begin
      descs_seen++;
      if (desc_queue.size() == 0) begin
        fail("descriptor with none expected");
      end else begin
        pkt_desc_t expected;
        expected = desc_queue.pop_front();
        action_count[m_desc.desc.action]++;
        if (m_desc.desc !== expected) begin
          fail($sformatf("descriptor\n  got      %p\n  expected %p", m_desc.desc, expected));
        end
      end
    end
    if (rst_n && event_lost) events_lost++;
  end

  // Events arrive in order, with the lost ones missing
  always @(posedge clk) begin
    if (rst_n && m_event.valid && m_event.ready) begin
      events_seen++;
      while (event_expected.size() != 0 && event_expected[0] !== m_event.evt) begin
        void'(event_expected.pop_front());
        if (events_lost == 0) fail("event skipped while none was lost");
      end
      if (event_expected.size() == 0) begin
        fail("event matches none expected");
      end else begin
        void'(event_expected.pop_front());
      end
    end
  end

  initial begin
    int unsigned packets;

    if (!$value$plusargs("packets=%d", packets)) packets = 4000;
    if (!$value$plusargs("desc_stall=%d", desc_stall)) desc_stall = 20;
    if (!$value$plusargs("event_stall=%d", event_stall)) event_stall = 50;
    $display("classifier test: %0d packets, descriptor stall %0d%%, event stall %0d%%", packets,
             desc_stall, event_stall);

    errors = 0;
    cycle = 0;
    events_predicted = 0;
    descs_sent = 0;
    descs_trimmed = 0;
    descs_fragment_trimmed = 0;
    rst_n = 1'b0;
    s_stored.valid = 1'b0;
    s_cfg.valid = 1'b0;
    for (int tenant = 0; tenant < TENANTS; tenant++) begin
      tenants[tenant] = '{default_action: DEFAULT_DROP, sa_base: '0, sa_count: '0};
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("padded")) begin
      send_padded();
      $display("cycle %0d: padded minimum frames sent", cycle);
    end

    // Reset values first, then random settings between bursts
    for (int unsigned index = 0; index < packets; index++) begin
      if (index % 500 == 100) begin
        end_sends();
        while (desc_queue.size() != 0) @(posedge clk);
        for (int tenant = 0; tenant < 8; tenant++) configure(tenant);
        end_configure();
        $display("cycle %0d: %0d packets sent, tenants reconfigured", cycle, index);
      end
      send_packet();
    end

    // Drain with both outputs always ready
    end_sends();
    desc_stall  = 0;
    event_stall = 0;
    repeat (200) @(posedge clk);
    if (desc_queue.size() != 0)
      fail($sformatf("%0d descriptors never came out", desc_queue.size()));
    if (events_seen + events_lost != events_predicted) begin
      fail($sformatf(
           "%0d events seen and %0d lost, %0d predicted", events_seen, events_lost, events_predicted
           ));
    end
    if (events_predicted == 0) fail("no null SA packets were sent");

    $display("descriptors %0d (%0d trimmed), events %0d, events lost %0d", descs_seen,
             descs_trimmed, events_seen, events_lost);
    $display("  apply %0d, bypass %0d, exception %0d, drop %0d", action_count[ACTION_APPLY],
             action_count[ACTION_BYPASS], action_count[ACTION_EXCEPTION],
             action_count[ACTION_DROP]);
    if (errors == 0 && descs_seen == descs_sent) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
