// Parser testbench

module tb_parser;

  import mcx_pkg::*;

  localparam int unsigned UserWidth = $bits(ingress_user_t);
  localparam int unsigned WatchdogCycles = 2_000_000;

  typedef struct {
    dir_e              dir;
    int unsigned       length;
    bit                error_sof;
    bit                error_last;
    tenant_t           tenant;
    int unsigned       number;
    logic [DATA_W-1:0] beats[$];
    parse_result_t     expected;
  } frame_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    ingress_user_t     user;
  } beat_t;

  typedef struct {
    parse_result_t result;
    ingress_user_t user;
    bit            full;
    bit            route;
    int unsigned   number;
  } expect_t;

  logic clk;
  logic rst_n;
  logic enable;

  mcx_axis_if #(.USER_W(UserWidth)) s_beat ();
  mcx_axis_if #(.USER_W(UserWidth)) m_beat ();
  mcx_parse_if m_parse ();

  mcx_parser dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .s_beat(s_beat),
      .m_beat(m_beat),
      .m_parse(m_parse)
  );

  frame_t      frames               [              $];
  beat_t       beat_queue           [              $];
  expect_t     result_queue         [              $];
  int unsigned errors;
  int unsigned cycle;
  int unsigned results_seen;
  int unsigned fields_checked;
  int unsigned routes_checked;
  int unsigned routes_adjusted;
  int unsigned routes_unread;
  int unsigned beats_seen;
  int unsigned reason_count         [INGRESS_REASONS];
  int unsigned gap_percent;
  int unsigned stall_percent;
  int unsigned result_stall_percent;
  int unsigned abort_percent;
  int unsigned resets_left;
  bit          input_closed;
  string       scenario;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Clock and watchdog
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

  // Frames generated at test time
  task automatic load_frames(int unsigned seed);
    string python;
    string path;
    int unsigned count;
    int code;
    int fd;
    string case_name;
    int unsigned direction;
    int unsigned beat_count;
    int unsigned reason;
    int unsigned l3;
    int unsigned vlan_count;
    int unsigned l3_offset;
    int unsigned l4_offset;
    int unsigned esp_offset;
    int unsigned payload_offset;
    int unsigned insert_offset;
    int unsigned next_header_offset;
    int unsigned l4_proto;
    int unsigned udp_encap;
    int unsigned ike;
    int unsigned esp;
    int unsigned fragment;
    ip_addr_t src_addr;
    ip_addr_t dst_addr;
    int unsigned src_port;
    int unsigned dst_port;
    logic [31:0] spi;
    logic [31:0] seq_low;
    logic [63:0] iv;
    int unsigned dscp;
    int unsigned ttl;
    int unsigned ecn;
    int unsigned ip_end;
    int unsigned route_unread;
    logic [15:0] dst_adjust;
    frame_t frame;
    logic [DATA_W-1:0] beat;

    if (!$value$plusargs("python=%s", python)) python = "python3";
    if (!$value$plusargs("count=%d", count)) count = 300;
    if (!$value$plusargs("case=%s", case_name)) case_name = scenario;
    path = $sformatf("dv/tests/cases/parser/%s_%0d.txt", case_name, seed);
    code = $system(
        $sformatf(
            "%s dv/parser/gen_frames.py --scenario %s --seed %0d --count %0d --out %s",
            python,
            scenario,
            seed,
            count,
            path
        )
    );
    if (code != 0) begin
      $display("ERROR frame generator exit %0d", code);
      $display("TEST FAILED");
      $finish;
    end

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      $display("TEST FAILED");
      $finish;
    end
    while ($fscanf(
        fd,
        "F %d %d %d %d %d %d %d\n",
        direction,
        frame.length,
        frame.error_sof,
        frame.error_last,
        frame.tenant,
        beat_count,
        frame.number
    ) == 7) begin
      frame.dir = dir_e'(direction);
      frame.beats.delete();
      for (int unsigned index = 0; index < beat_count; index++) begin
        void'($fscanf(fd, "%h\n", beat));
        frame.beats.push_back(beat);
      end
      // Read into plain variables, because Verilator cannot scan into packed struct members
      if ($fscanf(
              fd,
              "E %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %h %d %d %h %h %h %d %d %d %d %d %h\n",
              reason,
              vlan_count,
              l3,
              l3_offset,
              l4_offset,
              esp_offset,
              payload_offset,
              insert_offset,
              next_header_offset,
              l4_proto,
              udp_encap,
              ike,
              esp,
              fragment,
              src_addr,
              dst_addr,
              src_port,
              dst_port,
              spi,
              seq_low,
              iv,
              dscp,
              ttl,
              ecn,
              ip_end,
              route_unread,
              dst_adjust
          ) != 27) begin
        $display("ERROR malformed expectation for frame %0d", frame.number);
        $display("TEST FAILED");
        $finish;
      end
      frame.expected = '0;
      frame.expected.reason = ingress_reason_e'(reason);
      frame.expected.vlan_count = 2'(vlan_count);
      frame.expected.l3 = l3_e'(l3);
      frame.expected.l3_offset = offset_t'(l3_offset);
      frame.expected.l4_offset = offset_t'(l4_offset);
      frame.expected.esp_offset = offset_t'(esp_offset);
      frame.expected.payload_offset = offset_t'(payload_offset);
      frame.expected.insert_offset = offset_t'(insert_offset);
      frame.expected.next_header_offset = offset_t'(next_header_offset);
      frame.expected.l4_proto = 8'(l4_proto);
      frame.expected.udp_encap = udp_encap[0];
      frame.expected.ike = ike[0];
      frame.expected.esp = esp[0];
      frame.expected.fragment = fragment[0];
      frame.expected.src_addr = src_addr;
      frame.expected.dst_addr = dst_addr;
      frame.expected.src_port = 16'(src_port);
      frame.expected.dst_port = 16'(dst_port);
      frame.expected.spi = spi;
      frame.expected.seq_low = seq_low;
      frame.expected.iv = iv;
      frame.expected.dscp = 6'(dscp);
      frame.expected.ttl = 8'(ttl);
      frame.expected.ecn = 2'(ecn);
      frame.expected.ip_end = pkt_len_t'(ip_end);
      frame.expected.route_unread = route_unread[0];
      frame.expected.dst_adjust = dst_adjust;
      frames.push_back(frame);
    end
    $fclose(fd);
    $display("loaded %0d frames from %s", frames.size(), path);
  endtask

  // Expected results
  function automatic ingress_user_t user_of(frame_t frame, bit error);
    ingress_user_t user;
    user = '0;
    user.sof = 1'b1;
    user.dir = frame.dir;
    user.tenant = frame.tenant;
    user.sa = SA_W'(frame.number);
    user.sa_valid = frame.number[0];
    user.policy = policy_e'(frame.number % 3);
    user.error = error;
    return user;
  endfunction

  function automatic logic [KEEP_W-1:0] keep_of(frame_t frame, int unsigned index);
    int unsigned bytes;
    bytes = frame.length - index * BEAT_BYTES;
    return bytes >= BEAT_BYTES ? '1 : (KEEP_W'(1) << bytes) - 1'b1;
  endfunction

  // Drive one beat and wait for it to be taken. Valid stays high afterwards, because Verilator
  // commits two writes of tvalid in one time step out of order. A caller that pauses calls
  // end_beats first.
  task automatic send_beat(beat_t beat);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      s_beat.tvalid <= 1'b0;
      @(posedge clk);
    end
    s_beat.tvalid <= 1'b1;
    s_beat.tdata  <= beat.data;
    s_beat.tkeep  <= beat.keep;
    s_beat.tlast  <= beat.last;
    s_beat.tuser  <= beat.user;
    do @(posedge clk); while (!s_beat.tready);
  endtask

  task automatic end_beats();
    s_beat.tvalid <= 1'b0;
  endtask

  // Reset in the middle of a frame, then offer beats that carry no sof
  task automatic mid_frame_reset();
    $display("cycle %0d: reset in mid-frame", cycle);
    s_beat.tvalid <= 1'b0;
    rst_n <= 1'b0;
    repeat ($urandom_range(2, 5)) @(posedge clk);
    beat_queue.delete();
    result_queue.delete();
    rst_n <= 1'b1;
    for (int unsigned index = 0; index < $urandom_range(1, 3); index++) begin
      send_beat('{data: {16{$urandom()}}, keep: '1, last: index[0], user: '0});
    end
  endtask

  task automatic send_frame(frame_t frame, bit may_cut);
    int unsigned cut;
    expect_t expected;
    beat_t beat;
    bit reset_here;

    // Cut some frames short, closing them with the next sof
    cut = frame.beats.size();
    if (may_cut && frame.beats.size() > 1 && $urandom_range(99) < abort_percent) begin
      cut = $urandom_range(1, frame.beats.size() - 1);
    end
    reset_here = resets_left > 0 && frame.beats.size() > 2 && $urandom_range(9) == 0;

    for (int unsigned index = 0; index < cut; index++) begin
      if (reset_here && index == 2) begin
        resets_left--;
        mid_frame_reset();
        input_closed = 1'b1;
        return;
      end
      beat.data = frame.beats[index];
      beat.keep = keep_of(frame, index);
      beat.last = index == frame.beats.size() - 1;
      beat.user =
          user_of(frame, (index == 0 && frame.error_sof) || (beat.last && frame.error_last));
      beat.user.sof = index == 0;
      beat_queue.push_back(beat);
      if (index == cut - 1) begin
        expected.result = frame.expected;
        expected.user =
            user_of(frame, frame.error_sof || frame.error_last && cut == frame.beats.size());
        expected.full = cut == frame.beats.size() && frame.expected.reason == INGRESS_OK;
        expected.route = cut == frame.beats.size() &&
            frame.expected.reason inside {INGRESS_OK, INGRESS_WINDOW};
        expected.number = frame.number;
        if (cut != frame.beats.size()) begin
          expected.result.reason = expected.user.error ? INGRESS_MAC_ERROR : INGRESS_MALFORMED;
        end
        result_queue.push_back(expected);
      end
      send_beat(beat);
    end
    input_closed = cut == frame.beats.size();
  endtask

  // With no gaps, stalls or cut frames every offered beat must be taken at once
  int unsigned since_reset;

  always @(posedge clk) begin
    since_reset <= rst_n ? since_reset + 1 : 0;
    if (gap_percent == 0 && stall_percent == 0 && result_stall_percent == 0 &&
        abort_percent == 0 && since_reset > 2 && enable && s_beat.tvalid && !s_beat.tready) begin
      fail("ingress stalled at full rate");
    end
  end

  // Writer side
  always @(posedge clk) begin
    m_beat.tready <= $urandom_range(99) >= stall_percent;
    m_parse.ready <= $urandom_range(99) >= result_stall_percent;
  end

  always @(posedge clk) begin
    if (rst_n && m_beat.tvalid && m_beat.tready) begin
      beats_seen++;
      if (beat_queue.size() == 0) begin
        fail("beat with none expected");
      end else begin
        beat_t expected;
        expected = beat_queue.pop_front();
        if (m_beat.tdata !== expected.data || m_beat.tkeep !== expected.keep ||
            m_beat.tlast !== expected.last || m_beat.tuser !== expected.user) begin
          fail($sformatf(
               "beat mismatch: last %0b/%0b user %h/%h",
               m_beat.tlast,
               expected.last,
               m_beat.tuser,
               expected.user
               ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_parse.valid && m_parse.ready) begin
      results_seen++;
      if (result_queue.size() == 0) begin
        fail("result with none expected");
      end else begin
        expect_t expected;
        expected = result_queue.pop_front();
        reason_count[m_parse.result.reason]++;
        if (m_parse.result.reason !== expected.result.reason) begin
          fail($sformatf(
               "frame %0d: reason %s, expected %s",
               expected.number,
               m_parse.result.reason.name(),
               expected.result.reason.name()
               ));
        end else if (expected.full) begin
          fields_checked++;
          if (m_parse.result !== expected.result) begin
            fail($sformatf(
                 "frame %0d: fields\n  got      %p\n  expected %p",
                 expected.number,
                 m_parse.result,
                 expected.result
                 ));
          end
        end
        // Check the routing header fields also when the walk ran past the window
        if (m_parse.result.reason === expected.result.reason && expected.route) begin
          routes_checked++;
          if (expected.result.dst_adjust != '0) routes_adjusted++;
          if (expected.result.route_unread) routes_unread++;
          if (m_parse.result.route_unread !== expected.result.route_unread ||
              m_parse.result.dst_adjust !== expected.result.dst_adjust) begin
            fail($sformatf(
                 "frame %0d: route unread %0d adjust %h, expected %0d and %h",
                 expected.number,
                 m_parse.result.route_unread,
                 m_parse.result.dst_adjust,
                 expected.result.route_unread,
                 expected.result.dst_adjust
                 ));
          end
        end
        if (m_parse.user !== expected.user) begin
          fail($sformatf(
               "frame %0d: user %h, expected %h", expected.number, m_parse.user, expected.user));
        end
      end
    end
  end

  // Stimulus
  initial begin
    int unsigned seed;
    int unsigned drain;

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "mix";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom_range(1, 1 << 20);
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("result_stall=%d", result_stall_percent)) result_stall_percent = 0;
    if (!$value$plusargs("aborts=%d", abort_percent)) abort_percent = 0;
    if (!$value$plusargs("resets=%d", resets_left)) resets_left = 0;
    $display(
        "parser test: scenario %s seed %0d gaps %0d%% stall %0d%% result stall %0d%% aborts %0d%% resets %0d",
        scenario, seed, gap_percent, stall_percent, result_stall_percent, abort_percent,
        resets_left);

    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    enable = 1'b1;
    s_beat.tvalid = 1'b0;
    s_beat.tdata = '0;
    s_beat.tkeep = '0;
    s_beat.tlast = 1'b0;
    s_beat.tuser = '0;
    input_closed = 1'b1;
    load_frames(seed);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Stray beats before the first sof are discarded
    send_beat('{data: '1, keep: '1, last: 1'b0, user: '0});
    send_beat('{data: '1, keep: '1, last: 1'b1, user: '0});

    foreach (frames[index]) begin
      // Hold traffic off between frames now and then
      if ($urandom_range(49) == 0 && input_closed) begin
        end_beats();
        enable <= 1'b0;
        repeat (3) @(posedge clk);
        if (s_beat.tready) fail("ingress ready while disabled between frames");
        enable <= 1'b1;
      end
      send_frame(frames[index], index != frames.size() - 1);
      if (index % 100 == 99) $display("cycle %0d: %0d frames sent", cycle, index + 1);
    end

    // Drain
    end_beats();
    drain = 0;
    while ((beat_queue.size() != 0 || result_queue.size() != 0) && drain < 10000) begin
      @(posedge clk);
      drain++;
    end
    if (beat_queue.size() != 0) fail($sformatf("%0d beats never came out", beat_queue.size()));
    if (result_queue.size() != 0)
      fail($sformatf("%0d results never came out", result_queue.size()));

    $display("frames %0d, beats out %0d, results %0d, checked in full %0d, errors %0d",
             frames.size(), beats_seen, results_seen, fields_checked, errors);
    for (int reason = 0; reason < INGRESS_REASONS; reason++) begin
      ingress_reason_e name;
      name = ingress_reason_e'(reason);
      $display("  reason %s: %0d", name.name(), reason_count[reason]);
    end
    $display("routing fields checked %0d, with an adjustment %0d, unread %0d", routes_checked,
             routes_adjusted, routes_unread);
    if (scenario == "routes" && (routes_adjusted == 0 || routes_unread == 0)) begin
      fail("no frame with a final destination adjustment or an unread routing header");
    end
    if (scenario == "padding" &&
        (reason_count[INGRESS_OK] == 0 || reason_count[INGRESS_UDP_CSUM] == 0)) begin
      fail("no padded frame that passed and none that failed its UDP checksum");
    end
    if (errors == 0 && results_seen > 0 && fields_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
