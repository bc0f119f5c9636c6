// Lifetimes, statistics and event writer testbench

module tb;

  import mcx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam longint unsigned EVT_BASE = 64'h0000_0010_0000_0000;
  localparam longint unsigned MSI_ADDR = 64'h0000_00fe_e000_0044;
  localparam int unsigned MSI_VALUE = 32'h5a5a_0001;

  typedef logic [COUNTERS-1:0][63:0] counters_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;

  always #1 clk = !clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Interfaces and configuration
  mcx_life_if life ();
  mcx_stat_if stat ();
  mcx_slot_fill_if fill ();
  mcx_slot_wb_if wb ();
  mcx_stats_rd_if rd ();
  mcx_event_if stats_events ();
  mcx_event_if classify_events ();
  mcx_event_if seq_events ();
  mcx_mem_wr_if mem ();

  logic [15:0] coal_count = 16'd8;
  logic [23:0] coal_timer = 24'd4096;
  logic msi_enable = 1'b0;
  logic [4:0] evt_size_log2 = 5'd6;
  logic [16:0] evt_cons = '0;
  logic [16:0] evt_prod;
  logic [31:0] events_lost;
  logic stats_lost;
  logic classify_lost = 1'b0;
  logic [DIRS-1:0][INGRESS_REASONS-1:0][63:0] ingress_counts;
  logic life_access;
  logic sa_stats_access;
  logic stats_ready;
  logic host_accept = 1'b0;
  logic host_drop_valid = 1'b0;
  ingress_reason_e host_drop_reason = INGRESS_OK;
  logic net_accept = 1'b0;
  logic net_drop_valid = 1'b0;
  ingress_reason_e net_drop_reason = INGRESS_OK;

  // Lease write errors, as the sequencing unit raises them
  mcx_expire_if lease_expire ();

  mcx_stats dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .evt_coal_count  (coal_count),
      .evt_coal_timer  (coal_timer),
      .life            (life.server),
      .stat            (stat.sink),
      .fill            (fill.stats_unit),
      .wb              (wb.stats_unit),
      .expire          (lease_expire.sink),
      .rd              (rd.server),
      .events          (stats_events.source),
      .host_accept     (host_accept),
      .host_drop_valid (host_drop_valid),
      .host_drop_reason(host_drop_reason),
      .net_accept      (net_accept),
      .net_drop_valid  (net_drop_valid),
      .net_drop_reason (net_drop_reason),
      .ingress_counts  (ingress_counts),
      .event_lost      (stats_lost),
      .life_access     (life_access),
      .sa_stats_access (sa_stats_access),
      .ready           (stats_ready)
  );

  mcx_event_wr evt_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .msi_enable     (msi_enable),
      .evt_base       (EVT_BASE),
      .evt_size_log2  (evt_size_log2),
      .evt_cons       (evt_cons),
      .msi_addr       (MSI_ADDR),
      .msi_data       (MSI_VALUE),
      .coal_count     (coal_count),
      .coal_timer     (coal_timer),
      .classify_events(classify_events.sink),
      .stats_events   (stats_events.sink),
      .seq_events     (seq_events.sink),
      .classify_lost  (classify_lost),
      .stats_lost     (stats_lost),
      .mem            (mem.client),
      .evt_prod       (evt_prod),
      .events_lost    (events_lost)
  );

  // -----------------------------------------------------------------------------------------
  // Host memory: random ready, responses in order after a random delay

  typedef struct {
    longint unsigned addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    longint due;
    logic error;
  } write_t;

  longint unsigned aw_queue[$];
  write_t resp_queue[$];
  write_t records[$];
  int msi_count = 0;
  int ready_percent = 70;
  int min_delay = 0;
  int max_delay = 40;

  // Writes answered with an error response: every fail_every-th record from the first, every other
  // MSI when fail_msis is set, and the next fail_times[slot] record writes to a slot (all when
  // negative)
  int fail_every = 0;
  logic fail_msis = 1'b0;
  int fail_times[int];
  int records_taken = 0;
  int msis_taken = 0;
  int msi_failures = 0;
  int slot_writes[int];

  // Driver's view: EVT_PROD may step over a slot only once a write of that slot has an OKAY answer,
  // in ring order, and the records it steps over are those the driver reads. A slot whose first
  // write failed owes an EVENTS_LOST record of the failed record's loss, and every later write of
  // it must be that record.
  write_t covered[$];
  int model_prod = 0;
  int covered_at_msi[$];
  write_t answered_ok[int];
  int slot_owed[int];
  int failed_events[$];
  int prod_lag_cycles = 0;

  logic data_ready_draw;
  int addresses_waiting = 0;

  always_ff @(posedge clk) begin
    mem.req_ready   <= rst_n && ($urandom_range(99) < ready_percent);
    data_ready_draw <= rst_n && ($urandom_range(99) < ready_percent);
  end

  // Data is taken only behind an accepted address, as the AXI master does
  assign mem.data_ready = data_ready_draw && addresses_waiting != 0;

  always @(posedge clk) begin
    write_t w;
    int slot;
    mem.done_valid <= 1'b0;
    mem.done_error <= 1'b0;
    if (!rst_n) begin
      aw_queue.delete();
      resp_queue.delete();
      addresses_waiting = 0;
      records.delete();
      covered.delete();
      answered_ok.delete();
      slot_owed.delete();
      failed_events.delete();
      model_prod = 0;
    end else begin
      if (mem.req_valid && mem.req_ready) begin
        if (mem.req_beats != 1) error($sformatf("event write of %0d beats", mem.req_beats));
        aw_queue.push_back(mem.req_addr);
      end
      if (mem.data_valid && mem.data_ready) begin
        if (aw_queue.size() == 0) error("write data before its address");
        else begin
          w.addr  = aw_queue.pop_front();
          w.data  = mem.data;
          w.strb  = mem.data_strb;
          w.due   = cycle + $urandom_range(max_delay, min_delay);
          w.error = 1'b0;
          if (w.addr == (MSI_ADDR & ~64'h3f)) begin
            // An MSI must follow the answers of every record it covers
            msi_count++;
            covered_at_msi.push_back(model_prod);
            if (w.strb != (64'hf << (MSI_ADDR & 64'h3c))) error("MSI strobe");
            if (w.data[8*(MSI_ADDR&64'h3c)+:32] != MSI_VALUE) error("MSI data");
            w.error = fail_msis && msis_taken % 2 == 0;
            msis_taken++;
          end else begin
            slot = int'((w.addr - EVT_BASE) >> 6);
            w.error = fail_every != 0 && records_taken % fail_every == 0;
            if (fail_times.exists(slot) && fail_times[slot] != 0) begin
              w.error = 1'b1;
              if (fail_times[slot] > 0) fail_times[slot]--;
            end
            records_taken++;
            if (slot_writes.exists(slot)) slot_writes[slot]++;
            else slot_writes[slot] = 1;
          end
          resp_queue.push_back(w);
        end
      end
      addresses_waiting = aw_queue.size();
      if (resp_queue.size() != 0 && resp_queue[0].due <= cycle) begin
        w = resp_queue.pop_front();
        mem.done_valid <= 1'b1;
        mem.done_error <= w.error;
        if (w.addr == (MSI_ADDR & ~64'h3f) && w.error) msi_failures++;
        if (w.addr != (MSI_ADDR & ~64'h3f)) begin
          records.push_back(w);
          answer_record(w);
        end
      end
    end
  end

  // Ring positions of EVT_PROD and EVT_CONS, which count modulo twice the ring size and lie at
  // most one ring behind the driver's view
  function automatic int behind_view(logic [16:0] index);
    int wrap;
    wrap = 2 << evt_size_log2;
    return ((model_prod - int'(index)) % wrap + wrap) % wrap;
  endfunction

  function automatic int prod_position();
    return model_prod - behind_view(evt_prod);
  endfunction

  function automatic int cons_position();
    return model_prod - behind_view(evt_cons);
  endfunction

  // Place an answered record write at its ring position and step the driver's view
  function automatic void answer_record(write_t w);
    int   size;
    int   position;
    int   count;
    logic lost;
    size = 1 << evt_size_log2;
    position = model_prod + ((int'((w.addr - EVT_BASE) >> 6) - model_prod) % size + size) % size;
    lost = record_field(w.data, EVT_OFF_TYPE, 1) == EVT_EVENTS_LOST;
    count = record_field(w.data, EVT_OFF_COUNT, 4);

    // Check a rewrite against the loss its slot owes
    if (slot_owed.exists(position)) begin
      if (!lost || count != slot_owed[position])
        error($sformatf(
              "slot %0d written again with type %0d count %0d, owes EVENTS_LOST of %0d",
              position % size,
              record_field(
                  w.data, EVT_OFF_TYPE, 1
              ),
              count,
              slot_owed[position]
              ));
    end else if (w.error) begin
      slot_owed[position] = lost ? count : 1;
      if (!lost) failed_events.push_back(record_event_index(w.data));
    end

    if (position >= cons_position() + size)
      error($sformatf("record written to ring position %0d with EVT_CONS %0d", position, evt_cons));
    if (!w.error) begin
      if (answered_ok.exists(position))
        error($sformatf("slot %0d written again after an OKAY answer", position % size));
      answered_ok[position] = w;
    end
    while (answered_ok.exists(
        model_prod
    )) begin
      covered.push_back(answered_ok[model_prod]);
      answered_ok.delete(model_prod);
      model_prod++;
    end
  endfunction

  // EVT_PROD never passes the driver's view, and it catches up within a bounded time. The writer
  // sees a response one cycle after this model sends it, and counts it a cycle later.
  always @(posedge clk) begin
    if (rst_n && evt_prod >= 17'(2 << evt_size_log2))
      error($sformatf("EVT_PROD %0d past twice the ring size", evt_prod));
    if (rst_n && behind_view(evt_prod) > 1 << evt_size_log2)
      error($sformatf("EVT_PROD %0d with only %0d records covered", evt_prod, model_prod));
    prod_lag_cycles = rst_n && behind_view(evt_prod) > 2 ? prod_lag_cycles + 1 : 0;
    if (prod_lag_cycles == (4 << evt_size_log2) + 64)
      error($sformatf("EVT_PROD %0d behind %0d records covered", evt_prod, model_prod));
  end

  // A driver that reads every record as soon as EVT_PROD covers it
  logic consume_all = 1'b0;

  always @(negedge clk) begin
    if (consume_all) evt_cons = evt_prod;
  end

  // -----------------------------------------------------------------------------------------
  // Helpers

  function automatic void error(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  task automatic idle_inputs();
    life.req_valid = 1'b0;
    life.write_valid = 1'b0;
    life.write_soft_crossed = 1'b0;
    life.write_hard_crossed = 1'b0;
    life.write_seq_overflow = 1'b0;
    stat.valid = 1'b0;
    fill.stats_valid = 1'b0;
    fill.seq_valid = 1'b0;
    wb.stats_req_valid = 1'b0;
    wb.seq_req_valid = 1'b0;
    rd.req_valid = 1'b0;
    classify_events.valid = 1'b0;
    seq_events.valid = 1'b0;
    lease_expire.valid = 1'b0;
    lease_expire.slot = '0;
  endtask

  task automatic reset_engine(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    wait (stats_ready);
    @(negedge clk);
  endtask

  task automatic fill_slot(slot_t slot, sa_t sa, life_limits_t limits, counters_t stats);
    @(negedge clk);
    fill.stats_valid = 1'b1;
    fill.slot = slot;
    fill.sa = sa;
    fill.life_only = 1'b0;
    fill.life = '0;
    fill.stats = stats;
    fill.limits = limits;
    do @(posedge clk); while (!fill.stats_ready);
    #0.5 fill.stats_valid = 1'b0;
  endtask

  // Take the handshake as the unit saw it at the edge, because its ready can change at that edge
  logic wb_taken;

  logic fill_taken;

  always_ff @(posedge clk) wb_taken <= wb.stats_req_valid && wb.stats_req_ready;
  always_ff @(posedge clk) fill_taken <= fill.stats_valid && fill.stats_ready;

  task automatic read_back(input slot_t slot, output life_count_t count, output counters_t stats);
    @(negedge clk);
    wb.stats_req_valid = 1'b1;
    wb.req_slot = slot;
    do @(negedge clk); while (!wb_taken);
    wb.stats_req_valid = 1'b0;
    if (!wb.stats_resp_valid) error("write-back read without response");
    count = wb.life;
    stats = wb.stats;
  endtask

  task automatic stats_read(input logic by_tenant, input slot_t slot, input tenant_t tenant,
                            input dir_e dir, output counters_t counters);
    @(negedge clk);
    rd.req_valid = 1'b1;
    rd.req_by_tenant = by_tenant;
    rd.req_slot = slot;
    rd.req_tenant = tenant;
    rd.req_dir = dir;
    do @(posedge clk); while (!rd.req_ready);
    #0.5 rd.req_valid = 1'b0;
    @(posedge clk);
    if (!rd.resp_valid) error("STATS_READ without response");
    counters = rd.resp_counters;
    #0.5;
  endtask

  // -----------------------------------------------------------------------------------------
  // Event model: every event the engine raised, in the order a record must show it

  typedef struct {
    event_type_e kind;
    tenant_t tenant;
    sa_t sa;
    int count;
    drop_reason_e reason;
  } expect_t;

  expect_t expected_life[$];
  event_t  seen_events  [$];

  always @(posedge clk) begin
    if (rst_n && stats_events.valid && stats_events.ready) seen_events.push_back(stats_events.evt);
  end

  function automatic void check_life_events(string what);
    expect_t e;
    int found;
    foreach (expected_life[i]) begin
      e = expected_life[i];
      found = 0;
      foreach (seen_events[j]) begin
        if (seen_events[j].kind == e.kind && seen_events[j].sa == e.sa &&
            seen_events[j].tenant == e.tenant)
          found++;
      end
      if (found != 1)
        error($sformatf("%s: event %s for SA %0d seen %0d times", what, e.kind.name(), e.sa, found
              ));
    end
    foreach (seen_events[j]) begin
      if (seen_events[j].kind inside {EVT_SOFT_LIFE, EVT_HARD_LIFE, EVT_SEQ_OVERFLOW}) begin
        found = 0;
        foreach (expected_life[i])
        if (expected_life[i].kind == seen_events[j].kind &&
                                       expected_life[i].sa == seen_events[j].sa)
          found = 1;
        if (!found)
          error($sformatf(
                "%s: unexpected %s for SA %0d", what, seen_events[j].kind.name(), seen_events[j].sa
                ));
      end
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // Outbound: a client that decides like dispatch, one packet per cycle on few slots

  task automatic life_hard_exact();
    localparam int unsigned Slots = 3;
    life_limits_t limits[Slots];
    life_count_t model[Slots];
    logic [63:0] accepted_bytes[Slots];
    logic pending_valid[2];
    slot_t pending_slot[2];
    life_count_t pending_count[2];
    slot_t current;
    slot_t asked;
    logic asking;
    pkt_len_t length;
    life_count_t now_count;
    logic soft_hit;
    logic hard_hit;

    $display("life_hard_exact: limits in bytes on slot 0, packets on 1, both on 2");
    for (int s = 0; s < Slots; s++) begin
      limits[s] = '0;
      if (s != 1) begin
        limits[s].bytes_soft = 64'($urandom_range(20000, 40000));
        limits[s].bytes_hard = limits[s].bytes_soft + 64'($urandom_range(1, 30000));
      end
      if (s != 0) begin
        limits[s].packets_soft = 64'($urandom_range(20, 60));
        limits[s].packets_hard = limits[s].packets_soft + 64'($urandom_range(0, 40));
      end
      fill_slot(slot_t'(s), sa_t'(100 + s), limits[s], '0);
      model[s] = '0;
      accepted_bytes[s] = '0;
    end
    pending_valid = '{0, 0};
    asking = 1'b0;

    // Each cycle: answer of last cycle's read, decision, write; then the next read
    for (int n = 0; n < 3000; n++) begin
      @(negedge clk);
      life.write_valid = 1'b0;
      life.write_soft_crossed = 1'b0;
      life.write_hard_crossed = 1'b0;
      life.write_seq_overflow = 1'b0;
      if (asking) begin
        if (!life.resp_valid) error("lifetime read without response");
        now_count = life.resp_count;
        for (int p = 1; p >= 0; p--) begin
          if (pending_valid[p] && pending_slot[p] == asked) now_count = pending_count[p];
        end
        if (now_count != model[asked]) begin
          error($sformatf(
                "slot %0d read %0d bytes %0d packets, model %0d and %0d",
                asked,
                now_count.bytes,
                now_count.packets,
                model[asked].bytes,
                model[asked].packets
                ));
        end
        length = pkt_len_t'($urandom_range(64, 1500));
        hard_hit = (limits[asked].bytes_hard != 0 &&
                    model[asked].bytes + length > limits[asked].bytes_hard) ||
            (limits[asked].packets_hard != 0 &&
             model[asked].packets + 1 > limits[asked].packets_hard);
        soft_hit = (limits[asked].bytes_soft != 0 &&
                    model[asked].bytes + length >= limits[asked].bytes_soft) ||
            (limits[asked].packets_soft != 0 &&
             model[asked].packets + 1 >= limits[asked].packets_soft);
        pending_valid[1] = pending_valid[0];
        pending_slot[1] = pending_slot[0];
        pending_count[1] = pending_count[0];
        pending_valid[0] = 1'b0;
        if (!model[asked].hard_expired) begin
          life.write_valid = 1'b1;
          life.write_slot = asked;
          life.write_tenant = tenant_t'(asked + 7);
          life.write_sa = sa_t'(100 + asked);
          if (hard_hit) begin
            model[asked].hard_expired = 1'b1;
            life.write_hard_crossed   = 1'b1;
            expected_life.push_back('{EVT_HARD_LIFE, tenant_t'(asked + 7), sa_t'(100 + asked), 0,
                                    DROP_NONE});
          end else begin
            model[asked].bytes += 64'(length);
            model[asked].packets += 1;
            accepted_bytes[asked] += 64'(length);
            if (soft_hit && !model[asked].soft_raised) begin
              life.write_soft_crossed = 1'b1;
              expected_life.push_back('{EVT_SOFT_LIFE, tenant_t'(asked + 7), sa_t'(100 + asked), 0,
                                      DROP_NONE});
            end
            model[asked].soft_raised |= soft_hit;
          end
          life.write_count = model[asked];
          pending_valid[0] = 1'b1;
          pending_slot[0]  = asked;
          pending_count[0] = model[asked];
        end
      end else begin
        pending_valid[1] = pending_valid[0];
        pending_slot[1]  = pending_slot[0];
        pending_count[1] = pending_count[0];
        pending_valid[0] = 1'b0;
      end

      // Mostly back to back on one slot
      current = $urandom_range(99) < 80 ? asked : slot_t'($urandom_range(Slots - 1));
      if (current >= Slots) current = 0;
      asking = $urandom_range(99) < 90;
      life.req_valid = asking;
      life.req_slot = current;
      asked = current;
    end
    @(negedge clk);
    idle_inputs();
    repeat (40) @(posedge clk);

    for (int s = 0; s < Slots; s++) begin
      life_count_t count;
      counters_t   stats;
      read_back(slot_t'(s), count, stats);
      $display("life_hard_exact: slot %0d charged %0d bytes %0d packets, expired %0b", s,
               count.bytes, count.packets, count.hard_expired);
      if (count != model[s]) error($sformatf("slot %0d write-back differs from model", s));
      if (limits[s].bytes_hard != 0 && count.bytes > limits[s].bytes_hard) error("bytes past hard");
      if (limits[s].packets_hard != 0 && count.packets > limits[s].packets_hard)
        error("packets past hard");
      if (!count.hard_expired) error($sformatf("slot %0d never expired", s));
    end
    check_life_events("life_hard_exact");
  endtask

  // -----------------------------------------------------------------------------------------
  // Inbound: commits charge only packets that passed

  task automatic send_update(tenant_t tenant, dir_e dir, logic sa_known, slot_t slot, logic sent,
                             drop_reason_e reason, pkt_len_t length, pkt_len_t out_length);
    stat.valid = 1'b1;
    stat.update = '{
        tenant: tenant,
        dir: dir,
        sa_known: sa_known,
        slot: slot,
        sent: sent,
        drop_reason: sent ? DROP_NONE : reason,
        length: length,
        out_length: out_length
    };
  endtask

  task automatic life_inbound_forged();
    life_limits_t limits;
    life_count_t model;
    life_count_t count;
    counters_t stats;
    counters_t expected_stats;
    pkt_len_t length;
    pkt_len_t out_length;
    logic passed;
    drop_reason_e reason;
    int expired_seen_at;
    int crossed_at;
    int k;

    $display("life_inbound_forged: forged and replayed packets between good ones");
    limits = '0;
    limits.bytes_soft = 64'd30000;
    limits.bytes_hard = 64'd60000;
    limits.packets_hard = 64'd70;
    fill_slot(slot_t'(5), sa_t'(555), limits, '0);
    model = '0;
    expected_stats = '0;
    crossed_at = -1;
    expired_seen_at = -1;
    k = 0;
    for (int n = 0; n < 600; n++) begin
      @(negedge clk);
      stat.valid = 1'b0;
      life.req_valid = 1'b0;
      if ($urandom_range(99) < 85) begin
        length = pkt_len_t'($urandom_range(64, 1500));
        passed = $urandom_range(99) < 35;
        reason = $urandom_range(1) ? DROP_ICV : DROP_REPLAY;
        out_length = length - pkt_len_t'($urandom_range(40, 60));
        send_update(tenant_t'(3), DIR_IN, 1'b1, slot_t'(5), passed, reason, length, out_length);
        if (passed) begin
          model.bytes += 64'(length);
          model.packets += 1;
          expected_stats[COUNTER_PACKETS] += 1;
          expected_stats[COUNTER_BYTES] += 64'(out_length);
          if (!model.soft_raised && model.bytes >= limits.bytes_soft) begin
            model.soft_raised = 1'b1;
            expected_life.push_back('{EVT_SOFT_LIFE, tenant_t'(3), sa_t'(555), 0, DROP_NONE});
          end
          if (!model.hard_expired &&
              (model.bytes >= limits.bytes_hard || model.packets >= limits.packets_hard)) begin
            model.hard_expired = 1'b1;
            crossed_at = k;
            expected_life.push_back('{EVT_HARD_LIFE, tenant_t'(3), sa_t'(555), 0, DROP_NONE});
          end
        end else begin
          expected_stats[COUNTER_DROP_FIRST+reason-1] += 1;
        end
        k++;
      end
      // Dispatch polls the slot and must see the expiry within three cycles of its commit
      life.req_valid = 1'b1;
      life.req_slot  = slot_t'(5);
      @(posedge clk);
      #0.1;
      if (life.resp_valid && life.resp_count.hard_expired && expired_seen_at < 0) begin
        expired_seen_at = k;
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (10) @(posedge clk);
    read_back(slot_t'(5), count, stats);
    $display("life_inbound_forged: %0d commits, %0d bytes %0d packets charged", k, count.bytes,
             count.packets);
    if (count != model) error("inbound lifetime differs from the model");
    if (stats != expected_stats) error("per-SA counters differ from the model");
    if (crossed_at >= 0 && (expired_seen_at < 0 || expired_seen_at > crossed_at + 4)) begin
      error($sformatf("expiry after commit %0d seen at commit %0d", crossed_at, expired_seen_at));
    end
    if (crossed_at < 0) error("test never reached the hard limit");
    check_life_events("life_inbound_forged");
  endtask

  // -----------------------------------------------------------------------------------------
  // Counters at commit, STATS_READ and reset in mid-traffic

  counters_t tenant_model[QUEUES];
  counters_t sa_model[8];

  task automatic counters_random(int updates, logic reset_midway);
    counters_t got;
    int stop_at;
    logic sent;
    drop_reason_e reason;
    tenant_t tenant;
    dir_e dir;
    slot_t slot;
    logic known;
    pkt_len_t length;
    pkt_len_t out_length;

    foreach (tenant_model[i]) tenant_model[i] = '0;
    foreach (sa_model[i]) begin
      sa_model[i] = '0;
      fill_slot(slot_t'(i + 16), sa_t'(i), '0, '0);
    end
    stop_at = reset_midway ? updates / 2 : updates;
    $display("counters: %0d updates on 8 slots and 4 tenants%s", updates,
             reset_midway ? ", reset half way" : "");
    for (int n = 0; n < stop_at; n++) begin
      @(negedge clk);
      stat.valid = 1'b0;
      if ($urandom_range(99) < 90) begin
        tenant = tenant_t'($urandom_range(3));
        dir = dir_e'($urandom_range(1));
        slot = slot_t'(16 + $urandom_range(7));
        known = $urandom_range(99) < 70;
        sent = $urandom_range(99) < 50;
        reason = drop_reason_e'($urandom_range(1, 12));
        length = pkt_len_t'($urandom_range(60, 9216));
        out_length = pkt_len_t'($urandom_range(60, 9300));
        // Inbound sent packets would charge lifetimes, which this test leaves to others
        send_update(tenant, dir, known, slot, sent, reason, length, out_length);
        if (sent) begin
          tenant_model[{tenant, dir}][COUNTER_PACKETS] += 1;
          tenant_model[{tenant, dir}][COUNTER_BYTES] += 64'(out_length);
        end else begin
          tenant_model[{tenant, dir}][COUNTER_DROP_FIRST+reason-1] += 1;
        end
        if (known && (sent || reason inside {DROP_DST_MISMATCH, DROP_HARD_LIFE, DROP_SEQ_OVERFLOW,
                                             DROP_REPLAY, DROP_ICV, DROP_PADDING, DROP_FLUSHED}))
        begin
          if (sent) begin
            sa_model[slot-16][COUNTER_PACKETS] += 1;
            sa_model[slot-16][COUNTER_BYTES] += 64'(out_length);
          end else sa_model[slot-16][COUNTER_DROP_FIRST+reason-1] += 1;
        end
      end
      // Snapshot reads between updates exercise the bypass of writes in flight
      if (!reset_midway && $urandom_range(99) < 5) begin
        fork
          begin
            counters_t snap;
            stats_read(1'b1, '0, tenant_t'(0), DIR_OUT, snap);
          end
        join_none
      end
    end
    @(negedge clk);
    stat.valid = 1'b0;
    wait fork;
    if (reset_midway) begin
      $display("counters: reset with updates in flight");
      reset_engine(3);
      foreach (tenant_model[i]) tenant_model[i] = '0;
      foreach (sa_model[i]) begin
        sa_model[i] = '0;
        fill_slot(slot_t'(i + 16), sa_t'(i), '0, '0);
      end
      // Access in the first cycle after reset
      send_update(tenant_t'(1), DIR_OUT, 1'b1, slot_t'(17), 1'b1, DROP_NONE, pkt_len_t'(100),
                  pkt_len_t'(100));
      tenant_model[{tenant_t'(1), DIR_OUT}][COUNTER_PACKETS] += 1;
      tenant_model[{tenant_t'(1), DIR_OUT}][COUNTER_BYTES] += 100;
      sa_model[1][COUNTER_PACKETS] += 1;
      sa_model[1][COUNTER_BYTES] += 100;
      @(negedge clk);
      stat.valid = 1'b0;
    end
    repeat (5) @(posedge clk);
    for (int t = 0; t < 8; t++) begin
      for (int d = 0; d < 2; d++) begin
        stats_read(1'b1, '0, tenant_t'(t), dir_e'(d), got);
        if (got != tenant_model[{tenant_t'(t), dir_e'(d)}])
          error($sformatf("tenant %0d dir %0d counters differ", t, d));
      end
    end
    for (int s = 0; s < 8; s++) begin
      stats_read(1'b0, slot_t'(16 + s), '0, DIR_OUT, got);
      if (got != sa_model[s]) error($sformatf("slot %0d counters differ", 16 + s));
    end
    $display("counters: all tenant and SA counters match");
  endtask

  // -----------------------------------------------------------------------------------------
  // Drop summaries: each summary covers the next drops of its tenant, and names the first reason

  task automatic drop_summary();
    drop_reason_e drops[4][$];
    int summed[4];
    int total;
    int tenant;
    drop_reason_e reason;
    event_t e;

    $display("drop_summary: count 5, timer 300");
    coal_count = 16'd5;
    coal_timer = 24'd300;
    seen_events.delete();
    total = 0;
    for (int n = 0; n < 800; n++) begin
      @(negedge clk);
      stat.valid = 1'b0;
      // A quiet stretch lets the timer close every window
      if ((n < 400 || n > 700) && $urandom_range(99) < 30) begin
        tenant = $urandom_range(3);
        reason = drop_reason_e'($urandom_range(1, 12));
        send_update(tenant_t'(tenant), DIR_OUT, 1'b0, '0, 1'b0, reason, pkt_len_t'(64),
                    pkt_len_t'(64));

        // Unknown SPIs are dropped silently, so no summary counts them
        if (reason != DROP_UNKNOWN_SPI) begin
          drops[tenant].push_back(reason);
          total++;
        end
      end
    end
    @(negedge clk);
    stat.valid = 1'b0;
    repeat (700) @(posedge clk);
    summed = '{0, 0, 0, 0};
    foreach (seen_events[i]) begin
      e = seen_events[i];
      if (e.kind != EVT_DROP_SUMMARY) continue;
      tenant = e.tenant;
      if (e.count == 0 || e.count > drops[tenant].size()) begin
        error($sformatf(
              "summary of %0d drops for tenant %0d with %0d left",
              e.count,
              tenant,
              drops[tenant].size()
              ));
        continue;
      end
      if (e.reason != drops[tenant][0])
        error($sformatf("summary reason %0d, first drop %0d", e.reason, drops[tenant][0]));
      repeat (e.count) void'(drops[tenant].pop_front());
      summed[tenant] += e.count;
    end
    foreach (drops[t])
      if (drops[t].size() != 0)
        error($sformatf("tenant %0d: %0d drops unsummarized", t, drops[t].size()));
    $display("drop_summary: %0d drops in %0d summaries", total, seen_events.size());
  endtask

  // -----------------------------------------------------------------------------------------
  // Event ring: full ring, lost events, MSI coalescing

  function automatic event_t classify_event(int index);
    event_t e;
    e = '0;
    e.kind = EVT_NULL_SA;
    e.tenant = tenant_t'(index % 64);
    e.l4_proto = 8'(index);
    e.src_port = 16'(index * 3);
    e.dst_port = 16'(index * 5);
    e.src_addr = {$urandom, $urandom, $urandom, $urandom};
    e.dst_addr = {$urandom, $urandom, $urandom, 32'(index)};
    return e;
  endfunction

  task automatic push_classify_event(int index);
    offer_event(1'b0, classify_event(index));
  endtask

  // Events offered in order, with the classifier losses counted before each
  event_t offered[$];
  int upstream_at_offer[$];
  int upstream_lost = 0;

  always @(posedge clk) begin
    if (rst_n && classify_lost) upstream_lost++;
  end

  // Offer one event on the classifier or the sequencing source until it is taken
  task automatic offer_event(logic from_seq, event_t e);
    offered.push_back(e);
    upstream_at_offer.push_back(upstream_lost);
    @(negedge clk);
    classify_events.valid = !from_seq;
    classify_events.evt = e;
    seq_events.valid = from_seq;
    seq_events.evt = e;
    do @(posedge clk); while (!(from_seq ? seq_events.ready : classify_events.ready));
    #0.5;
    classify_events.valid = 1'b0;
    seq_events.valid = 1'b0;
  endtask

  function automatic int record_field(logic [AXI_DATA_W-1:0] data, int offset, int bytes);
    return int'(data[8*offset+:32] & ((64'd1 << (8 * bytes)) - 1));
  endfunction

  task automatic evt_ring_full();
    int lost_records;
    int null_records;
    int last_index;
    int records_before;

    $display("evt_ring_full: ring of 4, 12 events, consumer stalled");
    evt_size_log2 = 5'd2;
    msi_enable = 1'b1;
    coal_count = 16'd2;
    coal_timer = 24'd100000;
    for (int i = 0; i < 12; i++) push_classify_event(i);
    repeat (200) @(posedge clk);
    if (records.size() != 4) error($sformatf("%0d records in a ring of 4", records.size()));
    if (events_lost != 8) error($sformatf("EVENTS_LOST %0d, expected 8", events_lost));
    if (msi_count != 2) error($sformatf("%0d MSIs for 4 records at count 2", msi_count));

    $display("evt_ring_full: consumer frees the ring");
    @(negedge clk);
    evt_cons = 17'd4;
    push_classify_event(12);
    repeat (200) @(posedge clk);
    if (records.size() != 6) error($sformatf("%0d records after room returned", records.size()));
    else begin
      if (record_field(records[4].data, EVT_OFF_TYPE, 1) != EVT_EVENTS_LOST)
        error("first record after room is not EVENTS_LOST");
      if (record_field(records[4].data, EVT_OFF_COUNT, 4) != 8) error("EVENTS_LOST count");
      if (record_field(records[5].data, EVT_OFF_PROTO, 1) != 12) error("event after EVENTS_LOST");
    end
    // Records go to base plus index mod 4
    foreach (records[i]) begin
      if (records[i].addr != EVT_BASE + 64 * (i % 4)) error($sformatf("record %0d address", i));
    end
    foreach (covered_at_msi[i]) begin
      if (covered_at_msi[i] < 2 * (i + 1))
        error($sformatf("MSI %0d before its records were answered", i));
    end
    if (evt_prod != 6) error($sformatf("EVT_PROD %0d", evt_prod));
    $display("evt_ring_full: %0d records, %0d lost, %0d MSIs", records.size(), events_lost,
             msi_count);
  endtask

  task automatic evt_coalesce(logic by_timer);
    int msis;
    $display("evt_coalesce: by %s", by_timer ? "timer 500" : "count 4");
    msi_enable = 1'b1;
    coal_count = by_timer ? 16'd1000 : 16'd4;
    coal_timer = by_timer ? 24'd500 : 24'd100000;
    for (int i = 0; i < 10; i++) push_classify_event(i);
    repeat (300) @(posedge clk);
    msis = msi_count;
    if (!by_timer && msis != 2) error($sformatf("%0d MSIs for 10 records at count 4", msis));
    if (by_timer && msis != 0) error("MSI before the timer");
    repeat (400) @(posedge clk);
    if (by_timer && msi_count != 1) error($sformatf("%0d MSIs after the timer", msi_count));
    if (!by_timer && msi_count != 2) error("MSI for 2 records before count or timer");
    foreach (records[i]) begin
      if (record_field(records[i].data, EVT_OFF_TYPE, 1) != EVT_NULL_SA) error("record type");
      if (record_field(records[i].data, EVT_OFF_SRC_PORT, 2) != i * 3) error("record port");
      if (record_field(records[i].data, EVT_OFF_TENANT, 1) != i) error("record tenant");
    end
    $display("evt_coalesce: %0d records, %0d MSIs", records.size(), msi_count);
  endtask

  // -----------------------------------------------------------------------------------------
  // Write errors: a failed record leaves EVT_PROD short of its slot and its event counts as lost

  task automatic push_mem_error_event(int index, output event_t e);
    e = '0;
    e.kind = EVT_MEM_ERROR;
    e.tenant = tenant_t'($urandom_range(63));
    e.sa = sa_t'($urandom_range(SA_COUNT - 1));
    e.access = mem_access_e'($urandom_range(3, 1));
    e.reason = drop_reason_e'(8'($urandom_range(12, 1)));
    e.count = 32'(index);
    offer_event(1'b1, e);
  endtask

  // Offer the next event of the run, NULL_SA and memory error in turn, then wait gap cycles
  task automatic push_next_event(int gap);
    event_t e;
    if (offered.size() % 2 == 0) push_classify_event(offered.size());
    else push_mem_error_event(offered.size(), e);
    repeat (gap) @(posedge clk);
  endtask

  // Position in offered of the event a record holds
  function automatic int record_event_index(logic [AXI_DATA_W-1:0] data);
    if (record_field(data, EVT_OFF_TYPE, 1) == EVT_MEM_ERROR) begin
      return record_field(data, EVT_OFF_COUNT, 4);
    end
    return record_field(
        data, EVT_OFF_DST_ADDR + 12, 1
    ) << 24 | record_field(
        data, EVT_OFF_DST_ADDR + 13, 1
    ) << 16 | record_field(
        data, EVT_OFF_DST_ADDR + 14, 1
    ) << 8 | record_field(
        data, EVT_OFF_DST_ADDR + 15, 1
    );
  endfunction

  function automatic void check_record_fields(int position, logic [AXI_DATA_W-1:0] data, event_t e);
    logic same;
    same = record_field(data, EVT_OFF_TYPE, 1) == e.kind &&
        record_field(data, EVT_OFF_TENANT, 1) == e.tenant;
    if (e.kind == EVT_MEM_ERROR) begin
      same &= record_field(data, EVT_OFF_SA, 2) == e.sa &&
          record_field(data, EVT_OFF_REASON, 1) == e.access;
    end else begin
      same &= record_field(data, EVT_OFF_PROTO, 1) == e.l4_proto &&
          record_field(data, EVT_OFF_SRC_PORT, 2) == e.src_port &&
          record_field(data, EVT_OFF_DST_PORT, 2) == e.dst_port;
    end
    if (!same) error($sformatf("record %0d fields differ from event %0d", position, e.count));
  endfunction

  // Walk the records EVT_PROD covers. Events appear once and in order, and the EVENTS_LOST
  // records ahead of each event add up to the events missing before it.
  int missing_events[$];

  function automatic void check_driver_view(string what);
    logic [AXI_DATA_W-1:0] data;
    int next;
    int index;
    int reported;
    int missing;
    int lost_records;

    next = 0;
    reported = 0;
    missing = 0;
    missing_events.delete();
    lost_records = 0;
    foreach (covered[i]) begin
      data = covered[i].data;
      if (record_field(data, EVT_OFF_TYPE, 1) == EVT_EVENTS_LOST) begin
        if (record_field(data, EVT_OFF_COUNT, 4) == 0) error($sformatf("record %0d: no loss", i));
        reported += record_field(data, EVT_OFF_COUNT, 4);
        lost_records++;
        continue;
      end
      index = record_event_index(data);
      if (index < next || index >= offered.size()) begin
        error($sformatf("record %0d holds event %0d, next expected %0d", i, index, next));
        continue;
      end
      missing += index - next;
      for (int m = next; m < index; m++) missing_events.push_back(m);
      if (reported != missing + upstream_at_offer[index]) begin
        error($sformatf(
              "%s: before event %0d, %0d events reported lost, %0d missing and %0d lost upstream",
              what,
              index,
              reported,
              missing,
              upstream_at_offer[index]
              ));
      end
      check_record_fields(i, data, offered[index]);
      next = index + 1;
    end
    missing += offered.size() - next;
    for (int m = next; m < offered.size(); m++) missing_events.push_back(m);
    if (reported != missing + upstream_lost)
      error($sformatf(
            "%s: %0d events reported lost, %0d missing and %0d lost upstream",
            what,
            reported,
            missing,
            upstream_lost
            ));
    if (events_lost != 32'(missing + upstream_lost))
      error($sformatf(
            "%s: EVENTS_LOST %0d, %0d events missing and %0d lost upstream",
            what,
            events_lost,
            missing,
            upstream_lost
            ));
    if (prod_position() != model_prod)
      error($sformatf("%s: EVT_PROD %0d, %0d records covered", what, evt_prod, model_prod));
    $display("%s: %0d of %0d events in %0d records, %0d lost and %0d lost upstream in %0d %s",
             what, offered.size() - missing, offered.size(), covered.size(), missing,
             upstream_lost, lost_records, "EVENTS_LOST records");
  endfunction

  function automatic int writes_to(int slot);
    return slot_writes.exists(slot) ? slot_writes[slot] : 0;
  endfunction

  // Count of the EVENTS_LOST record that EVT_PROD covers at a given ring position
  function automatic int covered_lost_count(int position);
    if (position >= covered.size() || record_field(
            covered[position].data, EVT_OFF_TYPE, 1
        ) != EVT_EVENTS_LOST)
      return -1;
    return record_field(covered[position].data, EVT_OFF_COUNT, 4);
  endfunction

  // Check that the events missing from the driver's view are the failed ones and the dropped ones
  function automatic void check_missing(string what, int dropped_count);
    int failed_missing;
    failed_missing = 0;
    foreach (failed_events[i]) begin
      if (!(failed_events[i] inside {missing_events}))
        error($sformatf("%s: event %0d failed but is present", what, failed_events[i]));
      else failed_missing++;
    end
    if (missing_events.size() != failed_missing + dropped_count)
      error($sformatf(
            "%s: %0d events missing, %0d failed and %0d dropped",
            what,
            missing_events.size(),
            failed_missing,
            dropped_count
            ));
  endfunction

  function automatic void expect_writes(string what, int slot, int start, int count);
    if (writes_to(slot) - start != count)
      error($sformatf(
            "%s: %0d writes to slot %0d, expected %0d", what, writes_to(slot) - start, slot, count
            ));
  endfunction

  function automatic void expect_lost_record(string what, int position, int count);
    if (covered_lost_count(position) != count)
      error($sformatf(
            "%s: ring position %0d holds EVENTS_LOST of %0d, expected %0d",
            what,
            position,
            covered_lost_count(
                position
            ),
            count
            ));
  endfunction

  function automatic void expect_lost_register(string what, int start, int count);
    if (int'(events_lost) - start != count)
      error($sformatf(
            "%s: EVENTS_LOST rose by %0d, expected %0d", what, int'(events_lost) - start, count));
  endfunction

  // Each MSI follows one more covered record at least, and the last follows them all
  task automatic check_msis(string what);
    repeat (2500) @(posedge clk);
    foreach (covered_at_msi[i]) begin
      if (covered_at_msi[i] < i + 1)
        error($sformatf("%s: MSI %0d with %0d records covered", what, i, covered_at_msi[i]));
    end
    if (msi_count == 0 || covered_at_msi[msi_count-1] != model_prod)
      error($sformatf("%s: no MSI after the timer for the last records", what));
    $display("%s: %0d records covered, %0d MSIs, %0d failed", what, model_prod, msi_count,
             msi_failures);
  endtask

  task automatic evt_mem_errors();
    localparam int Slots = 64;
    int slot;
    int position;
    int writes_before;
    int failed;
    int lost_before;

    msi_enable  = 1'b1;
    coal_count  = 16'd4;
    coal_timer  = 24'd2000;
    consume_all = 1'b1;

    $display("evt_mem_errors: 40 events, every fourth record write and every other MSI fail");
    fail_every = 4;
    fail_msis  = 1'b1;
    for (int i = 0; i < 40; i++) push_next_event($urandom_range(30));
    repeat (300) @(posedge clk);
    fail_every = 0;
    failed = 0;
    foreach (records[i]) if (records[i].error) failed++;
    if (failed == 0) error("no record write failed");
    $display("evt_mem_errors: %0d record writes, %0d failed", records.size(), failed);
    for (int i = 0; i < 2; i++) push_next_event(100);
    check_driver_view("every fourth write failing");
    check_missing("every fourth write failing", 0);

    // A classifier loss arrives while the failed slot waits for its rewrite
    $display("evt_mem_errors: classifier loss while a failed slot waits for a new event");
    position = model_prod;
    slot = position % Slots;
    writes_before = writes_to(slot);
    lost_before = int'(events_lost);
    fail_times[slot] = 2;
    push_next_event(100);
    @(negedge clk);
    classify_lost = 1'b1;
    @(negedge clk);
    classify_lost = 1'b0;
    repeat (100) @(posedge clk);
    expect_writes("classifier loss", slot, writes_before, 2);
    push_next_event(100);
    check_driver_view("classifier loss");
    check_missing("classifier loss", 0);
    expect_writes("classifier loss", slot, writes_before, 3);
    expect_lost_record("classifier loss", position, 1);
    expect_lost_record("classifier loss", position + 1, 1);
    expect_lost_register("classifier loss", lost_before, 2);
    check_msis("evt_mem_errors");
    if (msi_failures == 0) error("no MSI write failed");
  endtask

  // One failed write, with later records in flight and answered first
  task automatic evt_fail_one();
    localparam int Slots = 64;
    int position;
    int writes_before;
    int lost_before;

    consume_all = 1'b1;
    min_delay   = 20;
    for (int round = 0; round < 4; round++) begin
      $display("evt_fail_one: round %0d, the third of 6 events fails, the rest in flight", round);
      position = model_prod + 2;
      writes_before = writes_to(position % Slots);
      lost_before = int'(events_lost);
      fail_times[position%Slots] = 1;
      for (int i = 0; i < 6; i++) push_next_event(0);
      repeat (300) @(posedge clk);
      check_driver_view("third event failing");
      check_missing("third event failing", 0);
      expect_writes("third event failing", position % Slots, writes_before, 2);
      expect_lost_record("third event failing", position, 1);
      expect_lost_register("third event failing", lost_before, 1);
    end

    // The slot is written again with no new event to follow
    $display("evt_fail_one: the last event fails and no event follows");
    position = model_prod + 1;
    writes_before = writes_to(position % Slots);
    fail_times[position%Slots] = 1;
    for (int i = 0; i < 2; i++) push_next_event(0);
    repeat (300) @(posedge clk);
    check_driver_view("last event failing");
    check_missing("last event failing", 0);
    expect_writes("last event failing", position % Slots, writes_before, 2);
    expect_lost_record("last event failing", position, 1);
    $display("evt_fail_one: %0d records covered, %0d events failed", model_prod,
             failed_events.size());
  endtask

  // The rewrite fails too, and waits for a new event
  task automatic evt_fail_rewrite();
    localparam int Slots = 64;
    int position;
    int slot;
    int writes_before;
    int lost_before;
    int records_before;

    consume_all = 1'b1;
    for (int i = 0; i < 3; i++) push_next_event(20);
    repeat (100) @(posedge clk);
    for (int round = 0; round < 3; round++) begin
      $display("evt_fail_rewrite: round %0d, first write and rewrite fail", round);
      position = model_prod;
      slot = position % Slots;
      writes_before = writes_to(slot);
      lost_before = int'(events_lost);
      fail_times[slot] = 2;
      push_next_event(300);
      expect_writes("failed rewrite", slot, writes_before, 2);
      records_before = records_taken;
      repeat (2000) @(posedge clk);
      if (records_taken != records_before)
        error($sformatf("%0d record writes with no new event", records_taken - records_before));
      if (model_prod != position || prod_position() != position)
        error($sformatf(
              "EVT_PROD %0d, %0d records covered, slot %0d failed", evt_prod, model_prod, position
              ));

      $display("evt_fail_rewrite: a new event brings the third write");
      push_next_event(300);
      check_driver_view("failed rewrite");
      check_missing("failed rewrite", 0);
      expect_writes("failed rewrite", slot, writes_before, 3);
      expect_lost_record("failed rewrite", position, 1);
      expect_lost_register("failed rewrite", lost_before, 1);
    end
  endtask

  // Two failed slots with records in flight between them, healed in either order
  task automatic evt_fail_two();
    localparam int Slots = 64;
    int first;
    int second;
    int first_before;
    int second_before;
    int lost_before;

    consume_all = 1'b1;
    min_delay   = 20;
    for (int round = 0; round < 4; round++) begin
      first = model_prod + 1;
      second = model_prod + 3 + round % 2;
      first_before = writes_to(first % Slots);
      second_before = writes_to(second % Slots);
      lost_before = int'(events_lost);
      fail_times[first%Slots] = round < 2 ? 1 : 2;
      fail_times[second%Slots] = 1;
      $display("evt_fail_two: round %0d, positions %0d and %0d fail, the first %0s", round, first,
               second, round < 2 ? "once" : "twice");
      for (int i = 0; i < 7; i++) push_next_event(0);
      repeat (300) @(posedge clk);
      if (round >= 2) begin
        // The later slot is healed, but EVT_PROD waits at the earlier one
        if (model_prod != first || prod_position() != first)
          error($sformatf(
                "EVT_PROD %0d, %0d covered, slot %0d still failing", evt_prod, model_prod, first));
        push_next_event(300);
      end
      check_driver_view("two failures");
      check_missing("two failures", 0);
      expect_writes("two failures", first % Slots, first_before, round < 2 ? 2 : 3);
      expect_writes("two failures", second % Slots, second_before, 2);
      expect_lost_record("two failures", first, 1);
      expect_lost_record("two failures", second, 1);
      expect_lost_register("two failures", lost_before, 2);
    end
  endtask

  // A slot that always fails holds EVT_PROD, lets the ring fill behind it and is written once for
  // each new event
  task automatic evt_fail_stuck();
    localparam int SizeLog2 = 5;
    localparam int Slots = 1 << SizeLog2;
    localparam int Events = 40;
    int position;
    int slot;
    int writes_before;
    int lost_before;
    int records_before;

    evt_size_log2 = 5'(SizeLog2);
    consume_all   = 1'b1;
    // Start far enough in that EVT_PROD wraps at twice the ring size once the slot heals
    for (int i = 0; i < 30; i++) push_next_event(10);
    repeat (100) @(posedge clk);
    position = model_prod;
    slot = position % Slots;
    writes_before = writes_to(slot);
    lost_before = int'(events_lost);
    fail_times[slot] = -1;
    $display("evt_fail_stuck: every write to slot %0d fails, %0d events in a ring of %0d", slot,
             Events, Slots);
    push_next_event(300);
    expect_writes("stuck slot", slot, writes_before, 2);
    for (int i = 0; i < Events; i++) push_next_event(60);
    repeat (300) @(posedge clk);
    if (model_prod != position || prod_position() != position)
      error($sformatf(
            "EVT_PROD %0d, %0d covered, slot %0d always failing", evt_prod, model_prod, position));
    expect_writes("stuck slot", slot, writes_before, 2 + Events);
    expect_lost_register("stuck slot", lost_before, 1 + Events - (Slots - 1));
    records_before = records_taken;
    repeat (3000) @(posedge clk);
    if (records_taken != records_before)
      error($sformatf("%0d record writes with no new event", records_taken - records_before));
    $display("evt_fail_stuck: %0d writes to slot %0d, none while idle, EVENTS_LOST %0d", writes_to(
             slot) - writes_before, slot, events_lost);

    $display("evt_fail_stuck: the slot heals, and the next event brings its EVENTS_LOST record");
    fail_times.delete(slot);
    for (int i = 0; i < 3; i++) push_next_event(300);
    check_driver_view("stuck slot");
    check_missing("stuck slot", Events - (Slots - 1) + 1);
    expect_lost_record("stuck slot", position, 1);
    expect_lost_record("stuck slot", position + Slots, Events - (Slots - 1) + 1);
  endtask

  // The ring fills while a failed slot waits, and its rewrite goes out on a dropped event
  task automatic evt_fail_ring_full();
    int writes_before;
    int lost_before;

    $display("evt_fail_ring_full: ring of 4, the fourth record and its rewrite fail");
    evt_size_log2 = 5'd2;
    msi_enable = 1'b0;
    for (int round = 0; round < 3; round++) begin
      @(negedge clk);
      evt_cons = evt_prod;
      while (model_prod % 4 != 0) push_next_event(60);
      @(negedge clk);
      evt_cons = evt_prod;
      writes_before = writes_to(3);
      lost_before = int'(events_lost);
      for (int i = 0; i < 3; i++) push_next_event(60);
      fail_times[3] = 2;
      push_next_event(300);
      expect_writes("ring full", 3, writes_before, 2);
      if (model_prod % 4 != 3) error($sformatf("%0d records covered before slot 3", model_prod));

      // Drop three events on the full ring, the first of which brings the rewrite
      for (int i = 0; i < 3; i++) push_next_event(100);
      expect_writes("ring full", 3, writes_before, 3);
      if (prod_position() != cons_position() + 4 || model_prod != cons_position() + 4)
        error($sformatf(
              "EVT_PROD %0d, %0d covered, ring full from %0d", evt_prod, model_prod, evt_cons));
      expect_lost_register("ring full", lost_before, 4);

      $display("evt_fail_ring_full: round %0d, the driver frees the ring", round);
      @(negedge clk);
      evt_cons = evt_prod;
      for (int i = 0; i < 2; i++) push_next_event(100);
      check_driver_view("ring full");
      check_missing("ring full", 3 * (round + 1));
      expect_lost_record("ring full", cons_position() - 1, 1);
      expect_lost_record("ring full", cons_position(), 3);
    end
  endtask

  // Every record write fails for a while, so the table of failed slots fills and later events are
  // dropped and counted
  task automatic evt_fail_all();
    localparam int Events = 40;
    int writes_before;
    int lost_before;

    consume_all = 1'b1;
    for (int i = 0; i < 3; i++) push_next_event(20);
    repeat (100) @(posedge clk);
    writes_before = records_taken;
    lost_before   = int'(events_lost);
    $display("evt_fail_all: every record write fails, %0d events", Events);
    fail_every = 1;
    for (int i = 0; i < Events; i++) push_next_event($urandom_range(10));
    repeat (300) @(posedge clk);
    if (int'(evt_prod) != 3) error($sformatf("EVT_PROD %0d with every write failing", evt_prod));
    if (int'(events_lost) - lost_before <= 16)
      error($sformatf(
            "EVENTS_LOST rose by %0d, no event dropped on a full table",
            int'(events_lost) - lost_before
            ));
    if (records_taken - writes_before > Events * 17)
      error($sformatf("%0d record writes for %0d events", records_taken - writes_before, Events));
    $display("evt_fail_all: %0d record writes, EVENTS_LOST rose by %0d",
             records_taken - writes_before, int'(events_lost) - lost_before);

    $display("evt_fail_all: memory heals, and new events bring the rewrites");
    fail_every = 0;
    for (int i = 0; i < 3; i++) push_next_event(300);
    check_driver_view("every write failing");
  endtask

  // No MSI while EVT_PROD waits at a failed slot, whatever records behind it were answered
  task automatic evt_fail_msi();
    localparam int Slots = 64;
    int position;
    int msis_before;

    msi_enable  = 1'b1;
    coal_count  = 16'd4;
    coal_timer  = 24'd1000;
    consume_all = 1'b1;
    for (int round = 0; round < 3; round++) begin
      // Let the timer signal the one record before the failed slot
      push_next_event(1500);
      position = model_prod;
      fail_times[position%Slots] = -1;
      $display("evt_fail_msi: round %0d, position %0d fails until healed", round, position);
      for (int i = 0; i < 4; i++) push_next_event(20);
      msis_before = msi_count;
      repeat (1500) @(posedge clk);
      if (msi_count != msis_before)
        error($sformatf("%0d MSIs while EVT_PROD waits at %0d", msi_count - msis_before, position));
      if (covered_at_msi[msi_count-1] > position)
        error($sformatf(
              "MSI with %0d records covered, EVT_PROD held at %0d",
              covered_at_msi[msi_count-1],
              position
              ));

      // Expect one MSI for the six records that EVT_PROD covers at once, and none left for the
      // timer
      fail_times.delete(position % Slots);
      push_next_event(1500);
      if (msi_count - msis_before != 1)
        error(
            $sformatf(
            "%0d MSIs after the failed slot was written again, expected 1", msi_count - msis_before
            ));
      if (covered_at_msi[msi_count-1] != model_prod)
        error($sformatf(
              "MSI with %0d records covered, %0d covered in all",
              covered_at_msi[msi_count-1],
              model_prod
              ));
      check_driver_view("MSI after a rewrite");
      check_missing("MSI after a rewrite", 0);
      expect_lost_record("MSI after a rewrite", position, 1);
    end
    check_msis("evt_fail_msi");
  endtask

  // Offer classifier events back to back, each in the cycle after the one before is taken
  task automatic stream_classify_events(int count);
    event_t e;
    @(negedge clk);
    for (int i = 0; i < count; i++) begin
      e = classify_event(offered.size());
      offered.push_back(e);
      upstream_at_offer.push_back(upstream_lost);
      classify_events.valid = 1'b1;
      classify_events.evt   = e;
      do @(posedge clk); while (!classify_events.ready);
      @(negedge clk);
    end
    classify_events.valid = 1'b0;
  endtask

  // A full ring of four, freed in the cycle after the first event that it drops, while events
  // keep coming. The EVENTS_LOST record must still come before the next event.
  task automatic evt_ring_refill();
    $display("evt_ring_refill: ring of 4, freed right after its first drop, 20 rounds");
    evt_size_log2 = 5'd2;
    for (int round = 0; round < 20; round++) begin
      // Fill the ring exactly, with nothing lost since the last EVENTS_LOST record
      @(negedge clk);
      evt_cons = evt_prod;
      push_next_event(60);
      while (model_prod - cons_position() < 4) push_next_event(60);

      // Stream events and free the ring right after the first is dropped
      fork
        stream_classify_events(6);
        begin
          do @(posedge clk); while (!(classify_events.ready || seq_events.ready));
          @(negedge clk);
          evt_cons = evt_prod;
        end
      join
      repeat (100) @(posedge clk);
    end
    consume_all = 1'b1;
    for (int i = 0; i < 2; i++) push_next_event(100);
    check_driver_view("evt_ring_refill");
  endtask

  // -----------------------------------------------------------------------------------------
  // Refill: a write-back read in the cycle after a fill sees the new record, not the inbound
  // count charged under the slot's previous SA

  // Present the write-back read in the cycle right after the fill handshake
  task automatic refill_and_read(input slot_t slot, input sa_t sa, input counters_t loaded_stats,
                                 input life_count_t loaded, output life_count_t count,
                                 output counters_t stats);
    @(negedge clk);
    fill.stats_valid = 1'b1;
    fill.slot = slot;
    fill.sa = sa;
    fill.life_only = 1'b0;
    fill.life = loaded;
    fill.stats = loaded_stats;
    fill.limits = '0;
    while (!fill.stats_ready) @(negedge clk);
    @(negedge clk);
    fill.stats_valid = 1'b0;
    wb.stats_req_valid = 1'b1;
    wb.req_slot = slot;
    while (!wb.stats_req_ready) @(negedge clk);
    @(negedge clk);
    wb.stats_req_valid = 1'b0;
    if (!wb.stats_resp_valid) error("write-back read without response");
    count = wb.life;
    stats = wb.stats;
  endtask

  task automatic life_refill_read();
    life_count_t count;
    life_count_t loaded;
    counters_t stats;
    counters_t loaded_stats;
    slot_t slot;
    int rounds;

    rounds = 40;
    $display("life_refill_read: %0d rounds of charge, write-back, refill and read", rounds);
    for (int r = 0; r < rounds; r++) begin
      slot = slot_t'($urandom_range(SLOTS - 1));

      // Charge the old SA inbound, so its word holds a charged count
      fill_slot(slot, sa_t'(r), '0, '0);
      for (int n = 0; n < 1 + $urandom_range(3); n++) begin
        @(negedge clk);
        send_update(tenant_t'(1), DIR_IN, 1'b1, slot, 1'b1, DROP_NONE, pkt_len_t'($urandom_range(
                    64, 1500)), pkt_len_t'(100));
      end
      @(negedge clk);
      stat.valid = 1'b0;
      repeat ($urandom_range(4, 8)) @(posedge clk);
      read_back(slot, count, stats);
      if (count.packets == 0) error($sformatf("slot %0d: inbound charge not seen", slot));

      // Refill with a new record and read it straight back
      loaded = '0;
      loaded.bytes = 64'($urandom());
      loaded.packets = 64'($urandom_range(1, 1000));
      loaded_stats = '0;
      loaded_stats[COUNTER_PACKETS] = 64'($urandom());
      refill_and_read(slot, sa_t'(r + 1000), loaded_stats, loaded, count, stats);
      if (count != loaded) begin
        error($sformatf(
              "slot %0d: read after refill gave %0d bytes %0d packets, loaded %0d %0d",
              slot,
              count.bytes,
              count.packets,
              loaded.bytes,
              loaded.packets
              ));
      end
      if (stats != loaded_stats) error($sformatf("slot %0d: counters after refill differ", slot));
    end
    $display("life_refill_read: done");
  endtask

  // -----------------------------------------------------------------------------------------
  // Lease write errors: the slot reads as hard-expired at dispatch and in its write-back, through
  // an update of the SA, until a fill of the slot

  task automatic life_read(input slot_t slot, output life_count_t count);
    @(negedge clk);
    life.req_valid = 1'b1;
    life.req_slot  = slot;
    @(posedge clk);
    #0.5 life.req_valid = 1'b0;
    if (!life.resp_valid) error("lifetime read without response");
    count = life.resp_count;
  endtask

  task automatic update_slot(slot_t slot, sa_t sa, dir_e dir);
    @(negedge clk);
    fill.stats_valid = 1'b1;
    fill.slot = slot;
    fill.sa = sa;
    fill.dir = dir;
    fill.life_only = 1'b1;
    fill.life = '0;
    fill.stats = '0;
    fill.limits = '0;
    do @(posedge clk); while (!fill.stats_ready);
    #0.5 fill.stats_valid = 1'b0;
    fill.life_only = 1'b0;
  endtask

  task automatic check_expired(input string step, input slot_t slot, input logic want);
    life_count_t count;
    counters_t   stats;
    life_read(slot, count);
    if (count.hard_expired !== want)
      error($sformatf(
            "%s: slot %0d reads hard-expired %0b at dispatch", step, slot, count.hard_expired));
    read_back(slot, count, stats);
    if (count.hard_expired !== want)
      error($sformatf("%s: slot %0d writes back hard-expired %0b", step, slot, count.hard_expired));
  endtask

  task automatic life_lease_expire();
    slot_t slot;
    slot_t other;
    life_count_t count;
    int rounds;

    rounds = 20;
    $display("life_lease_expire: %0d rounds of lease error, update and refill", rounds);
    for (int r = 0; r < rounds; r++) begin
      slot = slot_t'($urandom_range(SLOTS - 1));
      other = slot_t'((int'(slot) + 1 + $urandom_range(SLOTS - 2)) % SLOTS);
      fill.dir = DIR_OUT;
      fill_slot(slot, sa_t'(r), '0, '0);
      fill_slot(other, sa_t'(r + 100), '0, '0);
      check_expired("after fill", slot, 1'b0);

      // The error pulse, with a dispatch read of the slot in the same cycle
      @(negedge clk);
      lease_expire.valid = 1'b1;
      lease_expire.slot = slot;
      life.req_valid = 1'b1;
      life.req_slot = slot;
      @(posedge clk);
      #0.5 lease_expire.valid = 1'b0;
      life.req_valid = 1'b0;
      count = life.resp_count;
      if (!count.hard_expired)
        error($sformatf("slot %0d: read beside the error not expired", slot));
      repeat ($urandom_range(3)) @(posedge clk);
      check_expired("after error", slot, 1'b1);
      check_expired("other slot", other, 1'b0);

      // An update writes no lease, so the SA stays expired; a fill starts a new SA
      update_slot(slot, sa_t'(r), DIR_OUT);
      check_expired("after update", slot, 1'b1);
      fill_slot(slot, sa_t'(r + 200), '0, '0);
      check_expired("after refill", slot, 1'b0);
    end
    $display("life_lease_expire: done");
  endtask

  // -----------------------------------------------------------------------------------------
  // SA_UPDATE beside read-modify-writes: a clear offered at every cycle offset around a dispatch
  // decision or a commit charge of its slot. The model swaps the clear in at the first cycle after
  // its handshake in which dispatch writes the slot in neither that cycle nor the last (outbound),
  // or at the load of the commit pipeline (inbound), and counts only the charges after it.

  localparam int unsigned RaceCycles = 40;
  localparam int unsigned RaceRead = 10;
  localparam slot_t RaceOutMain = slot_t'(2);
  localparam slot_t RaceOutOther = slot_t'(3);
  localparam slot_t RaceInMain = slot_t'(6);
  localparam slot_t RaceInOther = slot_t'(7);

  function automatic string count_text(life_count_t count);
    return $sformatf(
        "%0d packets %0d bytes soft %0b hard %0b",
        count.packets,
        count.bytes,
        count.soft_raised,
        count.hard_expired
    );
  endfunction

  function automatic void check_race_count(string what, life_count_t count, life_count_t want);
    if (count != want) error({what, ": ", count_text(count), ", model ", count_text(want)});
  endfunction

  function automatic logic race_pick(int pattern, int c, logic from_other, output slot_t slot,
                                     input slot_t main, input slot_t other);
    int roll;
    slot = main;
    case (pattern)
      0: return c % 3 == 1 || c == RaceRead;
      1: return c < 22;
      default: begin
        roll = $urandom_range(99);
        if (from_other && roll < 25) slot = other;
        return c < 30 && roll < 80;
      end
    endcase
  endfunction

  typedef struct {
    logic   offered;
    logic   taken;
    longint taken_at;
  } race_offer_t;

  // Offer the update at its cycle and drop it once taken
  task automatic offer_update(inout race_offer_t offer, input int c, input int offset,
                              input slot_t slot, input dir_e dir, input life_limits_t limits);
    if (offer.taken) begin
      fill.stats_valid = 1'b0;
      fill.life_only   = 1'b0;
    end
    if (c == RaceRead + offset) begin
      fill.stats_valid = 1'b1;
      fill.slot = slot;
      fill.sa = sa_t'(900 + slot);
      fill.dir = dir;
      fill.life_only = 1'b1;
      fill.life = '0;
      fill.stats = '0;
      fill.limits = limits;
      offer.offered = 1'b1;
    end
  endtask

  // Note the handshake of the edge just passed, in the cycle count of the cycle before it
  function automatic void note_taken(inout race_offer_t offer);
    if (offer.offered && !offer.taken && fill_taken) begin
      offer.taken = 1'b1;
      offer.taken_at = cycle - 1;
    end
  endfunction

  // Charge one packet, or expire the SA at a packet past the hard limit
  function automatic life_count_t decide_model(life_count_t count, int packets_hard,
                                               pkt_len_t length);
    life_count_t next;
    next = count;
    if (int'(count.packets) + 1 > packets_hard) begin
      next.hard_expired = 1'b1;
    end else begin
      next.bytes += 64'(length);
      next.packets += 1;
      next.soft_raised |= int'(next.packets) >= 3;
    end
    return next;
  endfunction

  task automatic race_out(int offset, int pattern);
    slot_t asked;
    slot_t slot;
    logic asking;
    logic snapshot;
    longint snapshot_at;
    race_offer_t offer;
    logic swapped;
    logic rec_valid[2];
    slot_t rec_slot[2];
    life_count_t rec_count[2];
    logic last_write_valid;
    slot_t last_write_slot;
    life_count_t model[SLOTS];
    life_count_t now_count;
    life_count_t count;
    counters_t stats;
    int packets_hard;
    pkt_len_t length;

    packets_hard = $urandom_range(5, 14);
    fill.dir = DIR_OUT;
    fill_slot(RaceOutMain, sa_t'(902), '0, '0);
    fill_slot(RaceOutOther, sa_t'(903), '0, '0);
    model[RaceOutMain] = '0;
    model[RaceOutOther] = '0;
    rec_valid = '{1'b0, 1'b0};
    last_write_valid = 1'b0;
    asking = 1'b0;
    snapshot = 1'b0;
    offer = '{1'b0, 1'b0, 0};
    swapped = 1'b0;

    for (int c = 0; c < RaceCycles; c++) begin
      @(negedge clk);
      note_taken(offer);

      // Write of last cycle's decision, then the update offer
      life.write_valid = rec_valid[0];
      life.write_slot = rec_slot[0];
      life.write_count = rec_count[0];
      life.write_tenant = tenant_t'(1);
      life.write_sa = sa_t'(900 + rec_slot[0]);
      life.write_soft_crossed = 1'b0;
      life.write_hard_crossed = 1'b0;
      life.write_seq_overflow = 1'b0;
      wb.stats_req_valid = 1'b0;
      offer_update(offer, c, offset, RaceOutMain, DIR_OUT, '0);
      #0.1;

      // Swap point of the model
      if (offer.taken && !swapped && cycle > offer.taken_at &&
          !(rec_valid[0] && rec_slot[0] == RaceOutMain) && !(last_write_valid && last_write_slot == RaceOutMain))
      begin
        model[RaceOutMain] = '0;
        swapped = 1'b1;
      end

      // A write-back read answers with the count that a decision now would see
      if (snapshot && wb_taken) begin
        if (!wb.stats_resp_valid) error("write-back read without response");
        if (offer.taken && offer.taken_at < snapshot_at && !swapped)
          error($sformatf(
                "offset %0d pattern %0d cycle %0d: write-back read before the clear",
                offset,
                pattern,
                c
                ));
        check_race_count($sformatf(
                         "offset %0d pattern %0d cycle %0d: write-back read", offset, pattern, c),
                         wb.life, model[RaceOutMain]);
      end
      snapshot = 1'b0;

      // Decision on last cycle's read, forwarding the two writes it could not see, as dispatch does
      now_count = life.resp_count;
      if (rec_valid[1] && rec_slot[1] == asked) now_count = rec_count[1];
      if (rec_valid[0] && rec_slot[0] == asked) now_count = rec_count[0];
      rec_valid[1] = rec_valid[0];
      rec_slot[1] = rec_slot[0];
      rec_count[1] = rec_count[0];
      last_write_valid = rec_valid[0];
      last_write_slot = rec_slot[0];
      rec_valid[0] = 1'b0;
      if (asking) begin
        if (!life.resp_valid) error("lifetime read without response");
        check_race_count(
            $sformatf(
            "offset %0d pattern %0d cycle %0d: slot %0d decides on", offset, pattern, c, asked),
            now_count, model[asked]);
        length = pkt_len_t'($urandom_range(64, 1500));
        if (!model[asked].hard_expired) begin
          model[asked] = decide_model(model[asked], packets_hard, length);
        end
        if (!now_count.hard_expired) begin
          rec_valid[0] = 1'b1;
          rec_slot[0]  = asked;
          rec_count[0] = decide_model(now_count, packets_hard, length);
        end
      end

      // Next read
      asking = race_pick(pattern, c, 1'b1, slot, RaceOutMain, RaceOutOther);
      life.req_valid = asking;
      life.req_slot = slot;
      asked = slot;

      // Write-back reads of the slot in the cycles that dispatch leaves free
      if (!asking && $urandom_range(1)) begin
        wb.stats_req_valid = 1'b1;
        wb.req_slot = RaceOutMain;
        snapshot = 1'b1;
        snapshot_at = cycle;
      end
    end

    // Let the last write land and the clear swap in
    @(negedge clk);
    life.req_valid   = 1'b0;
    life.write_valid = rec_valid[0];
    life.write_slot  = rec_slot[0];
    life.write_count = rec_count[0];
    @(negedge clk);
    idle_inputs();
    if (offer.taken && !swapped) begin
      model[RaceOutMain] = '0;
      swapped = 1'b1;
    end
    repeat (3) @(posedge clk);
    if (!offer.taken)
      error($sformatf("offset %0d pattern %0d: update never offer.taken", offset, pattern));
    read_back(RaceOutMain, count, stats);
    check_race_count($sformatf(
                     "offset %0d pattern %0d: slot %0d writes back", offset, pattern, RaceOutMain),
                     count, model[RaceOutMain]);
    read_back(RaceOutOther, count, stats);
    if (count != model[RaceOutOther])
      error($sformatf("offset %0d pattern %0d: other slot differs", offset, pattern));
  endtask

  typedef struct {
    logic valid;
    slot_t slot;
    pkt_len_t length;
  } race_charge_t;

  function automatic life_count_t charge_model(life_count_t count, life_limits_t limits,
                                               pkt_len_t length);
    life_count_t next;
    next = count;
    next.bytes += 64'(length);
    next.packets += 1;
    if ((limits.packets_soft != 0 && next.packets >= limits.packets_soft) ||
        (limits.bytes_soft != 0 && next.bytes >= limits.bytes_soft))
      next.soft_raised = 1'b1;
    if ((limits.packets_hard != 0 && next.packets >= limits.packets_hard) ||
        (limits.bytes_hard != 0 && next.bytes >= limits.bytes_hard))
      next.hard_expired = 1'b1;
    return next;
  endfunction

  task automatic race_in(int offset, int pattern);
    slot_t slot;
    race_offer_t offer;
    logic loaded;
    race_charge_t charges[RaceCycles+4];
    life_count_t model[SLOTS];
    life_limits_t limits[SLOTS];
    life_limits_t new_limits;
    life_count_t count;
    counters_t stats;

    foreach (limits[s]) limits[s] = '0;
    limits[RaceInMain].packets_soft = 64'($urandom_range(2, 5));
    limits[RaceInMain].packets_hard = 64'($urandom_range(6, 13));
    new_limits = '0;
    new_limits.packets_soft = 64'(4);
    new_limits.packets_hard = 64'($urandom_range(7, 12));
    fill.dir = DIR_IN;
    fill_slot(RaceInMain, sa_t'(906), limits[RaceInMain], '0);
    fill_slot(RaceInOther, sa_t'(907), '0, '0);
    model[RaceInMain]  = '0;
    model[RaceInOther] = '0;
    foreach (charges[k]) charges[k] = '{1'b0, '0, '0};
    offer  = '{1'b0, 1'b0, 0};
    loaded = 1'b0;

    for (int c = 0; c < RaceCycles + 4; c++) begin
      @(negedge clk);
      note_taken(offer);
      stat.valid = 1'b0;
      offer_update(offer, c, offset, RaceInMain, DIR_IN, new_limits);

      // Charge of this cycle
      if (c < RaceCycles && race_pick(pattern, c, 1'b1, slot, RaceInMain, RaceInOther)) begin
        charges[c] = '{1'b1, slot, pkt_len_t'($urandom_range(64, 1500))};
        send_update(tenant_t'(4), DIR_IN, 1'b1, slot, 1'b1, DROP_NONE, charges[c].length,
                    charges[c].length);
      end
      #0.1;

      // The charge offer.taken two cycles ago writes now, and the load writes in a cycle without one
      if (c >= 2 && charges[c-2].valid) begin
        slot = charges[c-2].slot;
        model[slot] = charge_model(model[slot], limits[slot], charges[c-2].length);
      end else if (offer.taken && !loaded && cycle > offer.taken_at) begin
        model[RaceInMain] = '0;
        limits[RaceInMain] = new_limits;
        loaded = 1'b1;
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (4) @(posedge clk);
    if (!offer.taken || !loaded)
      error($sformatf("offset %0d pattern %0d: update never loaded", offset, pattern));
    read_back(RaceInMain, count, stats);
    check_race_count($sformatf("offset %0d pattern %0d: inbound slot writes back", offset, pattern),
                     count, model[RaceInMain]);
    life_read(RaceInMain, count);
    if (count.hard_expired != model[RaceInMain].hard_expired)
      error($sformatf(
            "offset %0d pattern %0d: inbound slot reads hard-expired %0b at dispatch, model %0b",
            offset,
            pattern,
            count.hard_expired,
            model[RaceInMain].hard_expired
            ));
    read_back(RaceInOther, count, stats);
    if (count != model[RaceInOther])
      error($sformatf("offset %0d pattern %0d: other inbound slot differs", offset, pattern));
  endtask

  task automatic life_update_race();
    int rounds;
    rounds = 0;
    $display("life_update_race: update offered 4 cycles before to 4 after a read-modify-write");
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int offset = -4; offset <= 4; offset++) begin
        for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
          race_out(offset, pattern);
          race_in(offset, pattern);
          rounds++;
        end
      end
      $display("life_update_race: pattern %0d done, %0d errors so far", pattern, errors);
    end
    $display("life_update_race: %0d rounds in each direction", rounds);
  endtask

  // -----------------------------------------------------------------------------------------
  // Reset from any state, and in mid-traffic: only charges made since the reset raise events or
  // expire slots, and every counter reads back what was charged since

  localparam int unsigned ResetSlots = 6;
  localparam int unsigned ResetInSlots = 4;

  slot_t        reset_slot        [ResetSlots];
  dir_e         reset_dir         [ResetSlots];
  tenant_t      reset_tenant      [ResetSlots];
  life_limits_t reset_limits      [ResetSlots];
  life_count_t  reset_life        [ResetSlots];
  counters_t    reset_stats       [ResetSlots];
  counters_t    reset_tenants     [    QUEUES];
  int           reset_polled = -1;

  // Hold reset with noise on the data fields, because only the valids of the ports are low
  task automatic reset_noisy(int cycles);
    logic [127:0] noise;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    reset_polled = -1;
    repeat (cycles) begin
      noise = {$urandom(), $urandom(), $urandom(), $urandom()};
      stat.update = noise[$bits(stat.update)-1:0];
      life.req_slot = slot_t'($urandom());
      wb.req_slot = slot_t'($urandom());
      fill.slot = slot_t'($urandom());
      fill.sa = sa_t'($urandom());
      @(posedge clk);
      #0.5;
    end
    rst_n = 1'b1;
    seen_events.delete();
    expected_life.delete();
    wait (stats_ready);
    @(negedge clk);
  endtask

  function automatic logic [63:0] limit_draw(int low, int high);
    return $urandom_range(3) == 0 ? 64'd0 : 64'($urandom_range(high, low));
  endfunction

  // Fill four inbound and two outbound slots with loaded counters
  task automatic reset_fill(int round);
    logic  taken;
    slot_t slot;
    foreach (reset_tenants[q]) reset_tenants[q] = '0;
    for (int i = 0; i < ResetSlots; i++) begin
      do begin
        slot  = slot_t'($urandom_range(SLOTS - 1));
        taken = 1'b0;
        for (int j = 0; j < i; j++) if (reset_slot[j] == slot) taken = 1'b1;
      end while (taken);
      reset_slot[i] = slot;
      reset_dir[i] = i < ResetInSlots ? DIR_IN : DIR_OUT;
      reset_tenant[i] = tenant_t'($urandom_range(TENANTS - 1));
      reset_limits[i] = '{
          bytes_soft: limit_draw(5000, 60000),
          bytes_hard: limit_draw(20000, 150000),
          packets_soft: limit_draw(5, 40),
          packets_hard: limit_draw(20, 80)
      };
      reset_life[i] = '0;
      for (int c = 0; c < COUNTERS; c++) reset_stats[i][c] = 64'($urandom());
      fill_slot(slot, sa_t'(round * ResetSlots + i + 1), reset_limits[i], reset_stats[i]);
    end
  endtask

  // Commit one sent packet or none, and poll the lifetime of one slot
  task automatic reset_traffic_cycle(int round);
    int i;
    pkt_len_t length;
    pkt_len_t out_length;
    logic soft_hit;
    logic hard_hit;
    @(negedge clk);

    // Check the last poll. The model charges ahead of the unit, so the unit may lag but never lead.
    if (reset_polled >= 0 && life.resp_valid && life.resp_count.hard_expired &&
        !reset_life[reset_polled].hard_expired)
      error($sformatf(
            "round %0d: slot %0d reads %s at dispatch before its hard limit",
            round,
            reset_slot[reset_polled],
            count_text(
                life.resp_count
            )
            ));
    reset_polled = -1;

    stat.valid = 1'b0;
    life.req_valid = 1'b0;
    if ($urandom_range(99) < 80) begin
      i = $urandom_range(ResetSlots - 1);
      // Send nothing more on an expired SA, as dispatch would
      if (reset_life[i].hard_expired) i = ResetSlots - 1;
      length = pkt_len_t'($urandom_range(64, 1500));
      out_length = length + pkt_len_t'($urandom_range(60));
      send_update(reset_tenant[i], reset_dir[i], 1'b1, reset_slot[i], 1'b1, DROP_NONE, length,
                  out_length);
      reset_tenants[{reset_tenant[i], reset_dir[i]}][COUNTER_PACKETS] += 1;
      reset_tenants[{reset_tenant[i], reset_dir[i]}][COUNTER_BYTES] += 64'(out_length);
      reset_stats[i][COUNTER_PACKETS] += 1;
      reset_stats[i][COUNTER_BYTES] += 64'(out_length);
      if (reset_dir[i] == DIR_IN) begin
        reset_life[i].bytes += 64'(length);
        reset_life[i].packets += 1;
        soft_hit = (reset_limits[i].bytes_soft != 0 &&
                reset_life[i].bytes >= reset_limits[i].bytes_soft) ||
            (reset_limits[i].packets_soft != 0 &&
             reset_life[i].packets >= reset_limits[i].packets_soft);
        hard_hit = (reset_limits[i].bytes_hard != 0 &&
                reset_life[i].bytes >= reset_limits[i].bytes_hard) ||
            (reset_limits[i].packets_hard != 0 &&
             reset_life[i].packets >= reset_limits[i].packets_hard);
        if (soft_hit && !reset_life[i].soft_raised) begin
          reset_life[i].soft_raised = 1'b1;
          expected_life.push_back('{EVT_SOFT_LIFE, reset_tenant[i],
                                  sa_t'(round * ResetSlots + i + 1), 0, DROP_NONE});
        end
        if (hard_hit && !reset_life[i].hard_expired) begin
          reset_life[i].hard_expired = 1'b1;
          expected_life.push_back('{EVT_HARD_LIFE, reset_tenant[i],
                                  sa_t'(round * ResetSlots + i + 1), 0, DROP_NONE});
        end
      end
    end

    // Poll one slot
    reset_polled   = $urandom_range(ResetSlots - 1);
    life.req_valid = 1'b1;
    life.req_slot  = reset_slot[reset_polled];
    @(posedge clk);
  endtask

  task automatic reset_check(int round);
    life_count_t count;
    counters_t   stats;
    @(negedge clk);
    reset_polled = -1;
    idle_inputs();
    repeat (40) @(posedge clk);
    for (int i = 0; i < ResetSlots; i++) begin
      read_back(reset_slot[i], count, stats);
      if (count != reset_life[i])
        error($sformatf(
              "round %0d: slot %0d reads %s, charged %s",
              round,
              reset_slot[i],
              count_text(
                  count
              ),
              count_text(
                  reset_life[i]
              )
              ));
      if (stats != reset_stats[i])
        error($sformatf("round %0d: slot %0d counters differ", round, reset_slot[i]));
    end
    for (int q = 0; q < QUEUES; q++) begin
      stats_read(1'b1, '0, tenant_t'(q >> 1), dir_e'(q & 1), stats);
      if (stats != reset_tenants[q])
        error($sformatf("round %0d: tenant %0d dir %0d counters differ", round, q >> 1, q & 1));
    end
    check_life_events($sformatf("life_reset_any_state round %0d", round));
    foreach (seen_events[j]) begin
      if (!(seen_events[j].kind inside {EVT_SOFT_LIFE, EVT_HARD_LIFE}))
        error($sformatf("round %0d: unexpected %s event", round, seen_events[j].kind.name()));
    end
    $display("life_reset_any_state: round %0d checked, %0d lifetime events, %0d errors so far",
             round, expected_life.size(), errors);
  endtask

  task automatic life_reset_any_state();
    int rounds;
    rounds = 4;
    consume_all = 1'b1;
    $display("life_reset_any_state: %0d rounds of reset, fill, traffic and read-back", rounds);
    for (int r = 0; r < rounds; r++) begin
      reset_noisy($urandom_range(1, 8));
      $display("life_reset_any_state: round %0d after a reset %s", r,
               r == 0 ? "from the start state" : "in mid-traffic");
      reset_fill(r);
      repeat ($urandom_range(300, 500)) reset_traffic_cycle(r);
      reset_check(r);

      // Commits in flight when the next reset comes
      repeat ($urandom_range(5, 60)) reset_traffic_cycle(r);
    end
  endtask

  // -----------------------------------------------------------------------------------------
  // Run

  initial begin
    idle_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "life_hard_exact";
    $display("tb_stats: test %s", test_name);
    reset_engine(5);
    case (test_name)
      "life_hard_exact": life_hard_exact();
      "life_inbound_forged": life_inbound_forged();
      "life_refill_read": life_refill_read();
      "life_lease_expire": life_lease_expire();
      "life_update_race": life_update_race();
      "life_reset_any_state": life_reset_any_state();
      "stats_counters": counters_random(3000, 1'b0);
      "stats_reset_mid_traffic": counters_random(2000, 1'b1);
      "drop_summary": drop_summary();
      "evt_ring_full": evt_ring_full();
      "evt_coal_count": evt_coalesce(1'b0);
      "evt_coal_timer": evt_coalesce(1'b1);
      "evt_mem_errors": evt_mem_errors();
      "evt_ring_refill": evt_ring_refill();
      "evt_fail_one": evt_fail_one();
      "evt_fail_rewrite": evt_fail_rewrite();
      "evt_fail_two": evt_fail_two();
      "evt_fail_stuck": evt_fail_stuck();
      "evt_fail_ring_full": evt_fail_ring_full();
      "evt_fail_msi": evt_fail_msi();
      "evt_fail_all": evt_fail_all();
      default: error({"unknown test ", test_name});
    endcase
    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

endmodule
