// Packet buffer unit testbench

module tb_buf;
  import mcx_pkg::*;

  localparam int unsigned RELEASE_PORTS = 3;
  localparam int unsigned RD_SLOTS = 8;
  localparam int unsigned LANE_WINDOW = 4;
  localparam int unsigned USER_W = $bits(ingress_user_t);
  localparam int unsigned LIVE_PAGE_LIMIT = 640;
  localparam int unsigned ESP_GROWTH = 100;

  // Test selection and knobs
  string test_name;
  int unsigned frames_per_writer;
  int unsigned watchdog_cycles;
  bit line_pacing;
  bit saturate;
  bit small_frames;
  int unsigned bad_percent;
  int unsigned truncate_percent;
  int unsigned stored_ready_percent;
  bit exact_model;
  bit hold_pool;
  bit require_line_rate;
  bit pressure;
  int unsigned live_limit;
  int unsigned take_percent;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit flush;
  int unsigned epoch;
  longint unsigned cycle;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Unit ports
  mcx_axis_if #(.USER_W(USER_W)) beat_in[DIRS] ();
  mcx_parse_if parse_in[DIRS] ();
  mcx_stored_if stored[DIRS] ();
  mcx_cell_wr_if lane_wr[LANES] ();
  mcx_cell_rd_if #(.SLOTS(RD_SLOTS)) cell_rd[XBAR_OUTPUTS] ();
  mcx_link_if walk[XBAR_OUTPUTS] ();
  mcx_page_free_if release_in[RELEASE_PORTS] ();
  mcx_tenant_cfg_if tenant_cfg ();
  logic [PAGE_COUNT_W-1:0] reserve_out;
  logic [PAGE_COUNT_W-1:0] reserve_in;
  logic [PAGE_COUNT_W-1:0] occupancy[TENANTS][DIRS];
  logic [PAGE_COUNT_W-1:0] free_pages;
  logic [DIRS-1:0] drop_valid;
  ingress_reason_e drop_reason[DIRS];
  tenant_t drop_tenant[DIRS];
  dir_e drop_dir[DIRS];

  mcx_buf #(
      .RELEASE_PORTS(RELEASE_PORTS),
      .RD_SLOTS(RD_SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .beat_in(beat_in),
      .parse_in(parse_in),
      .stored(stored),
      .lane_wr(lane_wr),
      .cell_rd(cell_rd),
      .walk(walk),
      .release_in(release_in),
      .tenant_cfg(tenant_cfg),
      .reserve_out(reserve_out),
      .reserve_in(reserve_in),
      .occupancy(occupancy),
      .free_pages(free_pages),
      .drop_valid(drop_valid),
      .drop_reason(drop_reason),
      .drop_tenant(drop_tenant),
      .drop_dir(drop_dir)
  );

  // Frames and packets as the model sees them
  class frame_c;
    int unsigned id;
    dir_e dir;
    ingress_user_t user;
    int unsigned length;
    int unsigned sent_beats;
    bit truncated;
    bit extra;
    parse_result_t result;
    logic [DATA_W-1:0] beats[];
    bit expect_keep;
    ingress_reason_e expect_reason;
    int unsigned pages;
    logic [CELL_W-1:0] cells[];
    bit known[];
    page_t chain[];
    int unsigned epoch;
  endclass

  int unsigned errors;
  int unsigned frame_ids;
  frame_c expect_kept[DIRS][$];
  frame_c expect_dropped[DIRS][$];
  parse_result_t parse_queue[DIRS][$];
  frame_c pool[$];
  frame_c release_queue[RELEASE_PORTS][$];
  frame_c page_owner[PAGES];
  int unsigned live_pages;
  int unsigned inflight_pages[DIRS];
  int unsigned model_occupancy[TENANTS][DIRS];
  int unsigned frames_sent[DIRS];
  int unsigned frames_done[DIRS];
  int unsigned packets_released;
  int unsigned cells_checked;
  int unsigned cells_written_back;
  int unsigned bufull_drops;

  // Work begun before a reset is abandoned
  function automatic bit stale(frame_c frame);
    return flush || frame.epoch != epoch;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] word;
    for (int i = 0; i < DATA_W / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word;
  endfunction

  function automatic logic [CELL_W-1:0] random_cell();
    return {random_beat(), random_beat()};
  endfunction

  function automatic int unsigned pages_of(int unsigned bytes);
    return (bytes + PAGE_BYTES - 1) / PAGE_BYTES;
  endfunction

  // Bank of a cell by the page mapping rule
  function automatic int unsigned bank_of(page_t page, bit second);
    return {page[0], page[1] ^ second};
  endfunction

  // Admission model: the grant rule on pages, applied in request order
  int unsigned cfg_min[TENANTS];
  bit cfg_split[TENANTS];
  int unsigned cfg_quota[TENANTS];
  int unsigned model_used[TENANTS][DIRS];
  int unsigned model_lent[DIRS];

  // Inbound half rounded down, outbound the rest
  function automatic int unsigned model_half(int unsigned tenant, dir_e dir);
    return dir == DIR_IN ? cfg_min[tenant] / 2 : cfg_min[tenant] - cfg_min[tenant] / 2;
  endfunction

  function automatic int unsigned model_total(int unsigned tenant);
    return model_used[tenant][DIR_OUT] + model_used[tenant][DIR_IN];
  endfunction

  // Pages a direction holds above the level that its tenant's rule guarantees
  function automatic int unsigned model_level(int unsigned tenant, dir_e dir);
    return cfg_split[tenant] ? model_used[tenant][dir] : model_total(tenant);
  endfunction

  function automatic int unsigned model_floor(int unsigned tenant, dir_e dir);
    return cfg_split[tenant] ? model_half(tenant, dir) : cfg_min[tenant];
  endfunction

  function automatic int unsigned model_above_half(int unsigned tenant, dir_e dir);
    int unsigned half = model_half(tenant, dir);
    return model_used[tenant][dir] > half ? model_used[tenant][dir] - half : 0;
  endfunction

  function automatic int unsigned model_above();
    int unsigned sum = 0;
    for (int t = 0; t < TENANTS; t++) begin
      if (cfg_split[t]) begin
        for (int d = 0; d < DIRS; d++) sum += model_above_half(t, dir_e'(d));
      end else if (model_total(t) > cfg_min[t]) begin
        sum += model_total(t) - cfg_min[t];
      end
    end
    return sum;
  endfunction

  function automatic int unsigned model_claim(int unsigned tenant);
    int unsigned claim = 0;
    for (int d = 0; d < DIRS; d++)
    claim += model_half(tenant, dir_e'(d)) + model_above_half(tenant, dir_e'(d));
    return claim;
  endfunction

  function automatic bit model_grant(int unsigned tenant, dir_e dir);
    int unsigned min_sum = 0;
    int unsigned claimed;
    int unsigned pool_size;
    int unsigned pool_used;
    int unsigned reserve;
    bit below_min;
    bit pool_room;
    bit reserve_room;
    for (int t = 0; t < TENANTS; t++) min_sum += cfg_min[t];
    claimed = min_sum + reserve_out + reserve_in;
    pool_size = claimed >= PAGES ? 0 : PAGES - claimed;
    pool_used = model_above() > model_lent[0] + model_lent[1]
        ? model_above() - model_lent[0] - model_lent[1] : 0;
    reserve = dir == DIR_IN ? reserve_in : reserve_out;
    below_min = model_level(tenant, dir) < model_floor(tenant, dir);
    pool_room = pool_used < pool_size;
    reserve_room = model_lent[dir] < reserve;
    if (model_total(tenant) >= cfg_quota[tenant]) return 0;
    if (!below_min) begin
      if (cfg_split[tenant] && model_claim(tenant) >= cfg_quota[tenant]) return 0;
      if (!(pool_room || reserve_room)) return 0;
      if (!pool_room) model_lent[dir]++;
    end
    model_used[tenant][dir]++;
    return 1;
  endfunction

  function automatic void model_release(int unsigned tenant, dir_e dir, int unsigned pages);
    int unsigned level = model_level(tenant, dir);
    int unsigned kept = model_floor(tenant, dir);
    int unsigned above_old;
    int unsigned above_new;
    int unsigned returned;
    above_old = level > kept ? level - kept : 0;
    above_new = level - pages > kept ? level - pages - kept : 0;
    returned = above_old - above_new;
    model_lent[dir] = model_lent[dir] > returned ? model_lent[dir] - returned : 0;
    model_used[tenant][dir] -= pages;
  endfunction

  // Build a frame and decide what the unit must do with it
  function automatic frame_c make_frame(dir_e dir, int unsigned length, int unsigned tenant,
                                        bit exact_admission);
    frame_c frame = new();
    int unsigned beats;
    frame.id = frame_ids++;
    frame.epoch = epoch;
    frame.dir = dir;
    frame.length = length;
    frame.user = '0;
    frame.user.dir = dir;
    frame.user.tenant = tenant_t'(tenant);
    frame.user.sa = sa_t'($urandom());
    frame.user.sa_valid = $urandom_range(1);
    frame.user.policy = $urandom_range(99) < 70 ? POLICY_APPLY : policy_e'($urandom_range(1, 2));
    beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    frame.beats = new[beats];
    foreach (frame.beats[i]) frame.beats[i] = random_beat();
    if (length % BEAT_BYTES != 0) begin
      frame.beats[beats-1] &= {DATA_W{1'b1}} >> (8 * (BEAT_BYTES - length % BEAT_BYTES));
    end
    frame.sent_beats = beats;
    frame.truncated  = beats > 1 && $urandom_range(99) < truncate_percent;
    if (frame.truncated) begin
      frame.sent_beats = $urandom_range(1, beats - 1);
      frame.length = frame.sent_beats * BEAT_BYTES;
    end
    frame.extra = !frame.truncated && dir == DIR_OUT && frame.user.policy == POLICY_APPLY
        && pages_of(length + ESP_GROWTH) > pages_of(length);
    frame.result = '0;
    for (int i = 0; i < $bits(parse_result_t) / 32; i++) begin
      frame.result[i*32+:32] = $urandom();
    end
    frame.result.reason = $urandom_range(99) < bad_percent ?
        ingress_reason_e'($urandom_range(1, 5)) : INGRESS_OK;
    frame.pages = pages_of(frame.length) + (frame.extra ? 1 : 0);

    // Expected outcome
    if (frame.result.reason != INGRESS_OK) begin
      frame.expect_reason = frame.result.reason;
    end else if (frame.truncated) begin
      frame.expect_reason = INGRESS_MALFORMED;
    end else begin
      frame.expect_reason = INGRESS_OK;
    end
    if (exact_admission) begin
      int unsigned granted = 0;
      bit denied = 0;
      for (int p = 0; p < frame.pages && !denied; p++) begin
        if (model_grant(tenant, dir)) granted++;
        else denied = 1;
      end
      if (denied && frame.expect_reason == INGRESS_OK) frame.expect_reason = INGRESS_BUF_FULL;
      if (frame.expect_reason != INGRESS_OK) model_release(tenant, dir, granted);
    end
    frame.expect_keep = frame.expect_reason == INGRESS_OK;

    // Cells as stored, before any lane writes back
    frame.cells = new[2 * frame.pages];
    frame.known = new[2 * frame.pages];
    for (int c = 0; c < 2 * frame.pages; c++) begin
      frame.known[c] = 2 * c < frame.sent_beats;
      frame.cells[c] = '0;
      if (2 * c < frame.sent_beats) frame.cells[c][DATA_W-1:0] = frame.beats[2*c];
      if (2 * c + 1 < frame.sent_beats) frame.cells[c][CELL_W-1:DATA_W] = frame.beats[2*c+1];
    end
    return frame;
  endfunction

  // Source: one frame on a writer, beats back to back
  for (genvar d = 0; d < DIRS; d++) begin : g_source
    frame_c send_queue[$];
    int unsigned tready_low;
    bit beat_placed;

    // Catch a beat taken twice, because the writer counts every handshake as a new beat
    always @(posedge clk) begin
      if (rst_n && !flush && beat_in[d].tvalid && beat_in[d].tready) begin
        if (!beat_placed) fail($sformatf("writer %0d took a beat the source did not place", d));
        beat_placed = 0;
      end
    end

    initial begin
      beat_in[d].tvalid = 1'b0;
      beat_in[d].tdata  = '0;
      beat_in[d].tkeep  = '0;
      beat_in[d].tlast  = 1'b0;
      beat_in[d].tuser  = '0;
    end

    task automatic send(frame_c frame);
      int unsigned gap;
      if (stale(frame)) return;
      if (frame.expect_keep) expect_kept[d].push_back(frame);
      else expect_dropped[d].push_back(frame);
      parse_queue[d].push_back(frame.result);
      frames_sent[d]++;
      for (int b = 0; b < frame.sent_beats && !stale(frame); b++) begin
        ingress_user_t user;
        bit last;
        last = !frame.truncated && b == frame.sent_beats - 1;
        user = frame.user;
        user.sof = b == 0;
        @(negedge clk);
        beat_in[d].tvalid = 1'b1;
        beat_in[d].tdata = frame.beats[b];
        beat_in[d].tlast = last;
        beat_in[d].tuser = USER_W'(user);
        beat_in[d].tkeep = last && frame.length % BEAT_BYTES != 0
            ? {KEEP_W{1'b1}} >> (BEAT_BYTES - frame.length % BEAT_BYTES) : {KEEP_W{1'b1}};
        beat_placed = 1;
        #4;
        while (!beat_in[d].tready && !stale(
            frame
        )) begin
          tready_low++;
          @(negedge clk);
          #4;
        end
      end
      // Idle time of a 100GbE MAC: preamble, gap and the frame at 100 Gb/s
      gap = ((frame.length + 20) * 8 * 425 + 99999) / 100000;
      gap = gap > frame.sent_beats ? gap - frame.sent_beats : 0;
      if (stale(frame) || (line_pacing && gap != 0)) begin
        idle();
        repeat (gap - 1) @(negedge clk);
      end
    endtask

    task automatic idle();
      @(negedge clk);
      beat_in[d].tvalid = 1'b0;
    endtask
  end

  // Parse results, sometimes ahead of the frame end and sometimes behind it
  for (genvar d = 0; d < DIRS; d++) begin : g_parse
    initial begin
      parse_in[d].valid  = 1'b0;
      parse_in[d].result = '0;
      parse_in[d].user   = '0;
      forever begin
        @(negedge clk);
        if (flush) begin
          parse_in[d].valid = 1'b0;
        end else if (!parse_in[d].valid && parse_queue[d].size() != 0 && $urandom_range(
                99
            ) < 60) begin
          parse_in[d].valid  = 1'b1;
          parse_in[d].result = parse_queue[d].pop_front();
        end
        #4;
        if (parse_in[d].valid && parse_in[d].ready) begin
          @(negedge clk);
          parse_in[d].valid = 1'b0;
          #0;
        end
      end
    end
  end

  // Stored packets and drop reports against the model
  for (genvar d = 0; d < DIRS; d++) begin : g_sink
    initial begin
      stored[d].ready = 1'b0;
      forever begin
        @(negedge clk);
        stored[d].ready = !flush && $urandom_range(99) < stored_ready_percent;
        #4;
        if (!flush && stored[d].valid && stored[d].ready) begin
          check_stored(stored[d].pkt, stored[d].result);
        end
        if (!flush && drop_valid[d]) begin
          check_drop(drop_reason[d], drop_tenant[d], drop_dir[d]);
        end
      end
    end

    task automatic check_stored(stored_pkt_t pkt, parse_result_t result);
      frame_c frame;
      if (expect_kept[d].size() == 0) begin
        fail($sformatf("dir %0d stored a packet the model dropped", d));
        return;
      end
      frame = expect_kept[d].pop_front();
      if (pkt.length != pkt_len_t'(frame.length) || pkt.pages != PAGE_COUNT_W'(frame.pages)
          || pkt.tenant != frame.user.tenant || pkt.dir != frame.dir || pkt.sa != frame.user.sa
          || pkt.sa_valid != frame.user.sa_valid || pkt.policy != frame.user.policy
          || result != frame.result) begin
        fail($sformatf(
             "dir %0d frame %0d stored as len %0d pages %0d, expected len %0d pages %0d",
             d,
             frame.id,
             pkt.length,
             pkt.pages,
             frame.length,
             frame.pages
             ));
      end
      frame.chain = new[frame.pages];
      frame.chain[0] = pkt.head;
      frame.chain[frame.pages-1] = pkt.tail;
      frames_done[d]++;
      inflight_pages[d] -= frame.pages;
      model_occupancy[frame.user.tenant][d] += frame.pages;
      pool.push_back(frame);
    endtask

    task automatic check_drop(ingress_reason_e reason, tenant_t tenant, dir_e dir);
      frame_c frame;
      // Under pressure any frame may find the buffer full, and reports keep their order
      if (pressure && reason == INGRESS_BUF_FULL && expect_kept[d].size() != 0
          && (expect_dropped[d].size() == 0 || expect_kept[d][0].id < expect_dropped[d][0].id)) begin
        frame = expect_kept[d].pop_front();
        frame.expect_reason = INGRESS_BUF_FULL;
        expect_dropped[d].push_front(frame);
      end
      if (expect_dropped[d].size() == 0) begin
        fail($sformatf(
             "dir %0d dropped a frame the model kept (reason %0d tenant %0d)", d, reason, tenant));
        return;
      end
      frame = expect_dropped[d].pop_front();
      if (reason != frame.expect_reason || tenant != frame.user.tenant || dir != frame.dir) begin
        fail($sformatf(
             "dir %0d frame %0d drop reason %0d tenant %0d, expected %0d tenant %0d",
             d,
             frame.id,
             reason,
             tenant,
             frame.expect_reason,
             frame.user.tenant
             ));
      end
      if (reason == INGRESS_BUF_FULL) bufull_drops++;
      frames_done[d]++;
      inflight_pages[d] -= frame.pages;
      live_pages -= frame.pages;
    endtask
  end

  // Directed crossbar test state
  localparam int unsigned XBAR_TEST_PAGES = 16;
  logic [CELL_W-1:0] xbar_cells[2*XBAR_TEST_PAGES];
  bit xbar_go;
  int unsigned xbar_round_count;
  int unsigned xbar_readers_done;

  // Readers: walk the chain, read every known cell through the crossbar, lanes write back
  for (genvar r = 0; r < XBAR_OUTPUTS; r++) begin : g_reader
    localparam bit IsLane = r < LANES;
    localparam int unsigned MaxWindow = IsLane ? LANE_WINDOW : RD_SLOTS;
    int unsigned reads;

    initial begin
      cell_rd[r].req_valid = '0;
      cell_rd[r].req_page = '0;
      cell_rd[r].req_cell = '0;
      cell_rd[r].req_head = '0;
      walk[r].rd_valid = 1'b0;
      walk[r].rd_page = '0;
      walk[r].wr_valid = 1'b0;
      walk[r].wr_page = '0;
      walk[r].wr_next = '0;
    end

    // Give the bank one-hot of each requested cell
    for (genvar s = 0; s < RD_SLOTS; s++) begin : g_bank
      assign cell_rd[r].req_bank[s] = cell_rd[r].req_valid[s] ? BANKS'(1) << cell_bank(
          cell_rd[r].req_page[s], cell_rd[r].req_cell[s]
      ) : '0;
    end

    // Check that every response answers an ack of its slot two cycles earlier, also right after reset
    logic [RD_SLOTS-1:0] ack_seen[2];
    bit reset_seen;

    always @(negedge clk) begin
      logic [RD_SLOTS-1:0] due;
      if (!rst_n) begin
        if (reset_seen && cell_rd[r].resp_valid) fail($sformatf("reader %0d response in reset", r));
        ack_seen[0] = '0;
        ack_seen[1] = '0;
        reset_seen  = 1;
      end else begin
        due = ack_seen[1];
        if (cell_rd[r].resp_valid && !due[cell_rd[r].resp_slot]) begin
          fail($sformatf(
               "reader %0d response for slot %0d not acknowledged two cycles earlier",
               r,
               cell_rd[r].resp_slot
               ));
        end
        if (due != '0 && !cell_rd[r].resp_valid) begin
          fail($sformatf("reader %0d response missing for acknowledged slots %b", r, due));
        end
        ack_seen[1] = ack_seen[0];
        ack_seen[0] = cell_rd[r].req_ack;
        reset_seen  = 0;
      end
    end

    // Fill every slot with a random written cell, round after round
    task automatic xbar_rounds(int unsigned rounds);
      int unsigned slot_cell[RD_SLOTS];
      int unsigned acks[RD_SLOTS];
      bit answered[RD_SLOTS];
      int unsigned answers;
      int unsigned waited;
      for (int round = 0; round < rounds; round++) begin
        @(negedge clk);
        for (int s = 0; s < RD_SLOTS; s++) begin
          slot_cell[s] = $urandom_range(2 * XBAR_TEST_PAGES - 1);
          acks[s] = 0;
          answered[s] = 0;
          cell_rd[r].req_valid[s] = 1'b1;
          cell_rd[r].req_page[s] = page_t'(slot_cell[s] / 2);
          cell_rd[r].req_cell[s] = slot_cell[s] % 2;
        end
        cell_rd[r].req_head = $clog2(RD_SLOTS)'($urandom_range(RD_SLOTS - 1));
        answers = 0;
        waited = 0;
        while (answers < RD_SLOTS && waited < 200) begin
          #4;
          for (int s = 0; s < RD_SLOTS; s++) begin
            if (cell_rd[r].req_ack[s]) begin
              acks[s]++;
              if (acks[s] > 1) fail($sformatf("reader %0d slot %0d acknowledged twice", r, s));
              cell_rd[r].req_valid[s] = 1'b0;
            end
          end
          if (cell_rd[r].resp_valid) begin
            int unsigned slot = cell_rd[r].resp_slot;
            if (answered[slot] || acks[slot] == 0) begin
              fail($sformatf("reader %0d response for slot %0d not waiting", r, slot));
            end else if (cell_rd[r].resp_data !== xbar_cells[slot_cell[slot]]) begin
              fail($sformatf(
                   "reader %0d slot %0d got the wrong data for cell %0d", r, slot, slot_cell[slot]
                   ));
            end
            if (!answered[slot]) answers++;
            answered[slot] = 1;
            cells_checked++;
          end
          @(negedge clk);
          waited++;
        end
        for (int s = 0; s < RD_SLOTS; s++) begin
          if (!answered[s])
            fail($sformatf("reader %0d round %0d slot %0d never answered", r, round, s));
        end
        cell_rd[r].req_valid = '0;
        repeat ($urandom_range(2)) @(negedge clk);
      end
    endtask

    initial begin
      wait (xbar_go);
      xbar_rounds(xbar_round_count);
      xbar_readers_done++;
    end

    task automatic walk_chain(frame_c frame);
      page_t page;
      page = frame.chain[0];
      for (int p = 1; p < frame.pages && !stale(frame); p++) begin
        @(negedge clk);
        walk[r].rd_valid = 1'b1;
        walk[r].rd_page  = page;
        #4;
        while (!walk[r].rd_ready && !stale(
            frame
        )) begin
          @(negedge clk);
          #4;
        end
        @(negedge clk);
        walk[r].rd_valid = 1'b0;
        #4;
        while (!walk[r].rd_resp_valid && !stale(
            frame
        )) begin
          @(negedge clk);
          #4;
        end
        if (stale(frame)) break;
        page = walk[r].rd_next;
        if (p == frame.pages - 1 && page != frame.chain[p]) begin
          fail($sformatf("frame %0d chain ends at %0d, tail is %0d", frame.id, page, frame.chain[p]
               ));
        end
        frame.chain[p] = page;
      end
      @(negedge clk);
      walk[r].rd_valid = 1'b0;
      if (stale(frame)) return;
      for (int link = 0; link < frame.chain.size(); link++) begin
        if (page_owner[frame.chain[link]] != null) begin
          fail($sformatf(
               "page %0d of frame %0d also belongs to frame %0d",
               frame.chain[link],
               frame.id,
               page_owner[frame.chain[link]].id
               ));
        end
        page_owner[frame.chain[link]] = frame;
      end
    endtask

    task automatic read_cells(frame_c frame, int unsigned window);
      int unsigned order[$];
      int unsigned slot_cell[RD_SLOTS];
      bit slot_busy[RD_SLOTS];
      bit slot_full[RD_SLOTS];
      logic [CELL_W-1:0] slot_data[RD_SLOTS];
      int unsigned next_request;
      int unsigned next_use;
      for (int position = 0; position < frame.known.size(); position++) begin
        if (frame.known[position]) order.push_back(position);
      end
      next_request = 0;
      next_use = 0;
      foreach (slot_busy[s]) begin
        slot_busy[s] = 0;
        slot_full[s] = 0;
      end
      while (next_use < order.size() && !stale(
          frame
      )) begin
        @(negedge clk);
        // Offer the next cells in free slots
        while (next_request < order.size() && next_request - next_use < window) begin
          int unsigned slot = next_request % window;
          int unsigned index = order[next_request];
          slot_cell[slot] = index;
          slot_busy[slot] = 1;
          slot_full[slot] = 0;
          cell_rd[r].req_valid[slot] = 1'b1;
          cell_rd[r].req_page[slot] = frame.chain[index/2];
          cell_rd[r].req_cell[slot] = index % 2;
          next_request++;
        end
        cell_rd[r].req_head = $clog2(RD_SLOTS)'(next_use % window);
        #4;
        // Acknowledged slots leave the request next cycle
        for (int s = 0; s < RD_SLOTS; s++) begin
          if (cell_rd[r].req_ack[s]) begin
            if (!cell_rd[r].req_valid[s]) fail($sformatf("reader %0d ack on idle slot %0d", r, s));
            cell_rd[r].req_valid[s] = 1'b0;
          end
        end
        if (cell_rd[r].resp_valid) begin
          int unsigned slot = cell_rd[r].resp_slot;
          if (!slot_busy[slot] || slot_full[slot]) begin
            fail($sformatf("reader %0d response for slot %0d not waiting", r, slot));
          end
          slot_full[slot] = 1;
          slot_data[slot] = cell_rd[r].resp_data;
          reads++;
        end
        // Use cells in order
        while (next_use < order.size() && slot_full[next_use%window]) begin
          int unsigned slot = next_use % window;
          if (slot_data[slot] !== frame.cells[slot_cell[slot]]) begin
            fail($sformatf(
                 "reader %0d frame %0d cell %0d (page %0d) data mismatch",
                 r,
                 frame.id,
                 slot_cell[slot],
                 frame.chain[slot_cell[slot]/2]
                 ));
          end
          cells_checked++;
          slot_busy[slot] = 0;
          slot_full[slot] = 0;
          next_use++;
        end
      end
      @(negedge clk);
      cell_rd[r].req_valid = '0;
    endtask

    if (IsLane) begin : g_lane
      initial begin
        lane_wr[r].valid = 1'b0;
        lane_wr[r].page = '0;
        lane_wr[r].cell_sel = 1'b0;
        lane_wr[r].data = '0;
      end

      // Write back some cells in place, as a lane does
      task automatic write_back(frame_c frame);
        int unsigned count;
        count = $urandom_range(1, 2 * frame.pages);
        for (int i = 0; i < count && !stale(frame); i++) begin
          int unsigned index = $urandom_range(2 * frame.pages - 1);
          logic [CELL_W-1:0] data = random_cell();
          @(negedge clk);
          lane_wr[r].valid = 1'b1;
          lane_wr[r].page = frame.chain[index/2];
          lane_wr[r].cell_sel = index % 2;
          lane_wr[r].data = data;
          #4;
          while (!lane_wr[r].ready && !stale(
              frame
          )) begin
            @(negedge clk);
            #4;
          end
          frame.cells[index] = data;
          frame.known[index] = 1;
          cells_written_back++;
        end
        @(negedge clk);
        lane_wr[r].valid = 1'b0;
      endtask

      // Lanes read, write back, read again and release
      initial begin
        forever begin
          frame_c frame;
          take(frame);
          if (frame != null) begin
            write_back(frame);
            read_cells(frame, $urandom_range(1, MaxWindow));
            give_back(frame);
          end
        end
      end
    end else begin : g_egress
      initial begin
        forever begin
          frame_c frame;
          take(frame);
          if (frame != null) give_back(frame);
        end
      end
    end

    task automatic take(output frame_c frame);
      frame = null;
      @(negedge clk);
      if (!flush && !hold_pool && pool.size() != 0 && $urandom_range(99) < take_percent) begin
        frame = pool.pop_front();
        walk_chain(frame);
        read_cells(frame, $urandom_range(1, MaxWindow));
      end
    endtask

    task automatic give_back(frame_c frame);
      if (!stale(frame)) release_queue[$urandom_range(RELEASE_PORTS-1)].push_back(frame);
    endtask
  end

  // Release ports
  for (genvar p = 0; p < RELEASE_PORTS; p++) begin : g_release
    initial begin
      release_in[p].valid = 1'b0;
      release_in[p].head = '0;
      release_in[p].tail = '0;
      release_in[p].pages = '0;
      release_in[p].tenant = '0;
      release_in[p].dir = DIR_OUT;
      forever begin
        frame_c frame;
        @(negedge clk);
        if (!flush && release_queue[p].size() != 0) begin
          frame = release_queue[p].pop_front();
          release_in[p].valid = 1'b1;
          release_in[p].head = frame.chain[0];
          release_in[p].tail = frame.chain[frame.pages-1];
          release_in[p].pages = PAGE_COUNT_W'(frame.pages);
          release_in[p].tenant = frame.user.tenant;
          release_in[p].dir = frame.dir;
          #4;
          while (!release_in[p].ready && !stale(
              frame
          )) begin
            @(negedge clk);
            #4;
          end
          @(negedge clk);
          release_in[p].valid = 1'b0;
          if (!stale(frame)) begin
            foreach (frame.chain[i]) page_owner[frame.chain[i]] = null;
            model_occupancy[frame.user.tenant][frame.dir] -= frame.pages;
            if (exact_model) model_release(frame.user.tenant, frame.dir, frame.pages);
            live_pages -= frame.pages;
            packets_released++;
          end
        end
      end
    end
  end

  // Bank traffic and first-cell spread
  longint unsigned bank_reads;
  longint unsigned bank_writes;
  longint unsigned measured_cycles;
  bit measuring;
  int unsigned first_cells[BANKS];
  int unsigned first_cell_misplaced;

  always @(posedge clk) begin
    if (rst_n && measuring) begin
      measured_cycles++;
      bank_reads += $countones(dut.u_pkt_buf.rd_en);
      bank_writes += $countones(dut.u_pkt_buf.wr_en_q);
    end
  end

  // One-cell frames: every ingress write is a first cell, expected in the bank of the page rule
  for (genvar d = 0; d < DIRS; d++) begin : g_first
    int unsigned bank_expected;
    logic [BANK_ADDR_W-1:0] addr_expected;
    bit check_next;

    always @(posedge clk) begin
      if (!rst_n) begin
        check_next <= 1'b0;
      end else begin
        check_next <= 1'b0;
        if (check_next && !(dut.u_pkt_buf.wr_en_q[bank_expected]
            && dut.u_pkt_buf.wr_addr_q[bank_expected] == addr_expected)) begin
          first_cell_misplaced++;
        end
        if (dut.ingress_cells[d].valid && dut.ingress_cells[d].ready && small_frames) begin
          if (!dut.ingress_cells[d].cell_sel) begin
            bank_expected = bank_of(dut.ingress_cells[d].page, 1'b0);
            addr_expected = dut.ingress_cells[d].page[PAGE_W-1:1];
            first_cells[bank_expected]++;
            check_next <= 1'b1;
          end
        end
      end
    end
  end

  // Configuration
  task automatic set_tenant(int unsigned tenant, int unsigned min_pages, int unsigned quota,
                            bit split = 0);
    @(negedge clk);
    tenant_cfg.valid = 1'b1;
    tenant_cfg.tenant = tenant_t'(tenant);
    tenant_cfg.cfg = '0;
    tenant_cfg.cfg.buf_min_pages = PAGE_COUNT_W'(min_pages);
    tenant_cfg.cfg.buf_min_split = split;
    tenant_cfg.cfg.buf_quota_pages = PAGE_COUNT_W'(quota);
    cfg_min[tenant] = min_pages;
    cfg_split[tenant] = split;
    cfg_quota[tenant] = quota;
    @(negedge clk);
    tenant_cfg.valid = 1'b0;
  endtask

  // Tenants of the traffic tests get the whole buffer and no minimum
  localparam int unsigned TRAFFIC_TENANTS = 8;

  task automatic configure_tenants();
    for (int t = 0; t < TRAFFIC_TENANTS; t++) set_tenant(t, 0, PAGES);
  endtask

  task automatic reset_model();
    foreach (expect_kept[d]) expect_kept[d].delete();
    foreach (expect_dropped[d]) expect_dropped[d].delete();
    foreach (parse_queue[d]) parse_queue[d].delete();
    pool.delete();
    foreach (release_queue[p]) release_queue[p].delete();
    foreach (page_owner[p]) page_owner[p] = null;
    live_pages = 0;
    foreach (inflight_pages[d]) inflight_pages[d] = 0;
    foreach (model_occupancy[t, d]) model_occupancy[t][d] = 0;
    foreach (cfg_min[t]) begin
      cfg_min[t]   = 0;
      cfg_split[t] = 0;
      cfg_quota[t] = 0;
      for (int d = 0; d < DIRS; d++) model_used[t][d] = 0;
    end
    foreach (model_lent[d]) model_lent[d] = 0;
    foreach (frames_sent[d]) begin
      frames_sent[d] = 0;
      frames_done[d] = 0;
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    flush = 1;
    epoch++;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
    flush = 0;
  endtask

  // Wait until every frame is answered and every packet released
  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while ((frames_done[0] != frames_sent[0] || frames_done[1] != frames_sent[1]
        || pool.size() != 0 || live_pages != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic wait_answers(int unsigned limit);
    int unsigned waited = 0;
    while ((frames_done[0] != frames_sent[0] || frames_done[1] != frames_sent[1])
        && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
  endtask

  // Quiescent accounting: unit occupancy, free pages and the model agree
  task automatic check_accounting(string where);
    int unsigned charged = 0;
    for (int t = 0; t < TENANTS; t++) begin
      for (int d = 0; d < DIRS; d++) begin
        charged += occupancy[t][d];
        if (occupancy[t][d] != PAGE_COUNT_W'(model_occupancy[t][d])) begin
          fail($sformatf(
               "%s: tenant %0d dir %0d holds %0d pages, model %0d",
               where,
               t,
               d,
               occupancy[t][d],
               model_occupancy[t][d]
               ));
        end
      end
    end
    if (charged + free_pages != PAGES || free_pages != PAGE_COUNT_W'(PAGES - live_pages)) begin
      fail($sformatf(
           "%s: charged %0d free %0d, model live %0d", where, charged, free_pages, live_pages));
    end
    $display("[%0d] %s: %0d pages charged, %0d free", cycle, where, charged, free_pages);
  endtask

  // Random traffic from both writers
  task automatic random_frame_length(output int unsigned length);
    int unsigned pick = $urandom_range(99);
    if (small_frames) length = $urandom_range(60, 64);
    else if (pick < 40) length = $urandom_range(60, 256);
    else if (pick < 85) length = $urandom_range(257, 2048);
    else length = $urandom_range(2049, MAX_FRAME_BYTES);
  endtask

  for (genvar d = 0; d < DIRS; d++) begin : g_traffic
    // A reset ends the run, since its tenants are unconfigured afterwards
    task automatic run(int unsigned count, int unsigned tenants);
      int unsigned start_epoch = epoch;
      for (int i = 0; i < count && !flush && epoch == start_epoch; i++) begin
        frame_c frame;
        int unsigned length;
        int unsigned truncate;
        random_frame_length(length);
        // The last frame ends with tlast, since only a later sof closes a truncated one
        truncate = truncate_percent;
        if (i == count - 1) truncate_percent = 0;
        frame = make_frame(dir_e'(d), length, $urandom_range(tenants - 1), 1'b0);
        truncate_percent = truncate;

        // Drop tvalid while the page limit holds the next frame back. Without pacing the last
        // beat would stay valid, and the writer would take a one-beat frame again every cycle.
        if (live_pages + frame.pages > live_limit) g_source[d].idle();
        while (live_pages + frame.pages > live_limit && !flush) @(negedge clk);
        if (stale(frame)) continue;
        live_pages += frame.pages;
        inflight_pages[d] += frame.pages;
        g_source[d].send(frame);
      end
      g_source[d].idle();
    endtask
  end

  task automatic run_traffic(int unsigned count, int unsigned tenants);
    fork
      g_traffic[0].run(count, tenants);
      g_traffic[1].run(count, tenants);
    join
  endtask

  // One frame at a time with exact admission
  task automatic send_exact(dir_e dir, int unsigned length, int unsigned tenant);
    frame_c frame;
    frame = make_frame(dir, length, tenant, 1'b1);
    live_pages += frame.pages;
    inflight_pages[dir] += frame.pages;
    if (dir == DIR_OUT) begin
      g_source[DIR_OUT].send(frame);
      g_source[DIR_OUT].idle();
    end else begin
      g_source[DIR_IN].send(frame);
      g_source[DIR_IN].idle();
    end
    wait_answers(2000);
  endtask

  // Scenarios
  task automatic test_random();
    configure_tenants();
    $display("[%0d] random traffic, %0d frames a writer", cycle, frames_per_writer);
    measuring = 1;
    run_traffic(frames_per_writer, 8);
    drain(200000);
    measuring = 0;
    check_accounting("after random traffic");
    if (pressure) begin
      $display("frames dropped with the buffer full: %0d", bufull_drops);
      if (bufull_drops == 0) fail("pressure never filled the buffer");
    end
  endtask

  // Random minimums under both rules, set again while frames come and go
  task automatic test_minimums();
    int unsigned sets = 0;
    int unsigned coincident = 0;
    bit traffic_done = 0;

    pressure = 1;
    for (int t = 0; t < TRAFFIC_TENANTS; t++) begin
      set_tenant(t, $urandom_range(0, 48), PAGES, 1'($urandom_range(0, 1)));
    end
    $display("[%0d] random traffic over minimums of both rules, %0d frames a writer", cycle,
             frames_per_writer);
    fork
      begin
        run_traffic(frames_per_writer, TRAFFIC_TENANTS);
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom_range(20, 300)) @(negedge clk);
          if (!traffic_done) begin
            set_tenant($urandom_range(0, TRAFFIC_TENANTS - 1), $urandom_range(0, 48), PAGES,
                       1'($urandom_range(0, 1)));
            sets++;
          end
        end
      end
      begin
        // Count grants beside a release of the same split tenant in the other direction
        while (!traffic_done) begin
          @(posedge clk);
          if (dut.u_admission.grant && dut.u_admission.release_accept
              && dut.u_admission.release_tenant == dut.u_admission.grant_tenant
              && dut.u_admission.release_dir != dut.u_admission.grant_dir
              && dut.u_admission.min_split[dut.u_admission.grant_tenant]) begin
            coincident++;
          end
        end
      end
    join
    drain(200000);
    check_accounting("after traffic over minimums");
    $display("[%0d] %0d TENANT_SET commands in traffic, %0d grants beside a release of the same split tenant the other way",
             cycle, sets, coincident);
    if (sets == 0) fail("no TENANT_SET in traffic");
    if (coincident == 0) fail("no grant beside a release of the same split tenant the other way");
  endtask

  task automatic test_reset();
    configure_tenants();
    $display("[%0d] traffic, then reset in mid-traffic", cycle);
    fork
      run_traffic(frames_per_writer, 8);
      begin
        repeat ($urandom_range(2000, 6000)) @(negedge clk);
        apply_reset($urandom_range(1, 5));
        $display("[%0d] reset done", cycle);
      end
    join_any
    wait fork;
    $display("[%0d] tenants configured again, traffic after reset", cycle);
    configure_tenants();
    run_traffic(frames_per_writer / 2, 8);
    drain(200000);
    check_accounting("after reset and traffic");
  endtask

  // Store frames whole and admit them page by page as the model predicts
  task automatic exact_setup();
    stored_ready_percent = 100;
    bad_percent = 0;
    truncate_percent = 0;
    exact_model = 1;
  endtask

  task automatic test_quota();
    // Pool traffic only in these steps: readers hold nothing
    exact_setup();
    configure_tenants();
    set_tenant(5, 4, 10);
    set_tenant(6, 8, 40);

    $display("[%0d] tenant 5 up to its quota of 10 pages", cycle);
    hold_pool = 1;
    for (int i = 0; i < 6; i++) send_exact(DIR_IN, 500, 5);
    if (bufull_drops == 0) fail("tenant 5 never hit its quota");
    check_accounting("tenant 5 at quota");

    $display("[%0d] tenant 1 takes the shared pool and the inbound reserve", cycle);
    for (int i = 0; i < 40; i++) send_exact(DIR_IN, MAX_FRAME_BYTES, 1);
    check_accounting("pool and inbound reserve used");

    $display("[%0d] tenant 6 still gets its minimum, tenant 2 the outbound reserve", cycle);
    for (int i = 0; i < 4; i++) send_exact(DIR_IN, 512, 6);
    for (int i = 0; i < 6; i++) send_exact(DIR_OUT, 2048, 2);
    check_accounting("minimum and outbound reserve");

    $display("[%0d] release everything", cycle);
    hold_pool = 0;
    drain(100000);
    check_accounting("all released");

    $display("[%0d] after release tenant 1 gets pages again", cycle);
    for (int i = 0; i < 3; i++) send_exact(DIR_OUT, 3000, 1);
    drain(100000);
    check_accounting("quota scenarios done");
  endtask

  // Send frames of two pages, then check the pages held and the frames refused
  task automatic send_pairs(dir_e dir, int unsigned tenant, int unsigned count, int unsigned held,
                            int unsigned refused, string where);
    int unsigned drops_before = bufull_drops;
    for (int i = 0; i < count; i++) send_exact(dir, dir == DIR_IN ? 512 : 400, tenant);
    if (occupancy[tenant][dir] != PAGE_COUNT_W'(held)) begin
      fail($sformatf(
           "%s: tenant %0d dir %0d holds %0d pages, expected %0d",
           where,
           tenant,
           dir,
           occupancy[tenant][dir],
           held
           ));
    end
    if (bufull_drops - drops_before != refused) begin
      fail($sformatf(
           "%s: %0d frames refused, expected %0d", where, bufull_drops - drops_before, refused));
    end
    check_accounting(where);
  endtask

  // Fill the shared pool and both reserves with tenant 1
  task automatic fill_pool();
    $display("[%0d] tenant 1 takes the shared pool and both reserves", cycle);
    hold_pool = 1;
    for (int i = 0; i < 40; i++) send_exact(DIR_IN, MAX_FRAME_BYTES, 1);
    for (int i = 0; i < 40; i++) send_exact(DIR_OUT, 100, 1);
    for (int i = 0; i < 8; i++) send_exact(DIR_IN, 100, 1);
    check_accounting("pool and reserves used");
  endtask

  task automatic release_all(string where);
    $display("[%0d] release everything", cycle);
    hold_pool = 0;
    drain(100000);
    check_accounting(where);
  endtask

  // A split minimum keeps one half for each direction, and the claim keeps the other half
  // inside the quota
  task automatic test_half_split();
    exact_setup();
    configure_tenants();
    set_tenant(3, 16, 64, 1);
    fill_pool();

    $display("[%0d] tenant 3 outbound backlog stops at its outbound half", cycle);
    send_pairs(DIR_OUT, 3, 6, model_half(3, DIR_OUT), 2, "outbound half");

    $display("[%0d] tenant 3 inbound still gets its inbound half", cycle);
    send_pairs(DIR_IN, 3, 4, model_half(3, DIR_IN), 0, "inbound half");
    release_all("split minimum released");

    $display("[%0d] quota of 20: outbound stops at the quota less the inbound half", cycle);
    set_tenant(3, 16, 20, 1);
    hold_pool = 1;
    send_pairs(DIR_OUT, 3, 8, 20 - model_half(3, DIR_IN), 2, "outbound up to the claim");
    send_pairs(DIR_IN, 3, 5, model_half(3, DIR_IN), 1, "inbound half at the quota");
    release_all("claim released");

    $display("[%0d] switch tenant 3 to halves while it holds pages above its minimum", cycle);
    set_tenant(3, 17, 64, 0);
    hold_pool = 1;
    send_pairs(DIR_OUT, 3, 12, 24, 0, "outbound above the shared minimum");
    set_tenant(3, 17, 64, 1);
    check_accounting("minimum split with pages held");
    send_pairs(DIR_IN, 3, 4, 8, 0, "inbound within its half after the switch");

    $display("[%0d] switch back to one shared minimum with pages held", cycle);
    set_tenant(3, 17, 64, 0);
    send_pairs(DIR_IN, 3, 2, 12, 0, "inbound from the pool after the switch back");
    release_all("half split done");
  endtask

  // A shared minimum can be taken whole by one direction, and the other direction then
  // gets pages only from the pool or its reserve
  task automatic test_shared_min();
    exact_setup();
    configure_tenants();
    set_tenant(3, 16, 64, 0);
    fill_pool();

    $display("[%0d] tenant 3 outbound backlog takes its whole minimum", cycle);
    send_pairs(DIR_OUT, 3, 10, cfg_min[3], 2, "outbound whole minimum");

    $display("[%0d] tenant 3 inbound finds no page left", cycle);
    send_pairs(DIR_IN, 3, 3, 0, 3, "inbound after the outbound backlog");
    release_all("shared minimum released");

    $display("[%0d] the same tenant with a split minimum keeps its inbound half", cycle);
    set_tenant(3, 16, 64, 1);
    fill_pool();
    send_pairs(DIR_OUT, 3, 10, model_half(3, DIR_OUT), 6, "outbound half only");
    send_pairs(DIR_IN, 3, 3, 2 * 3, 0, "inbound within its half");
    release_all("shared minimum done");
  endtask

  // Quota and minimum are zero until TENANT_SET, so every frame is refused
  task automatic test_unconfigured();
    int unsigned lengths[4] = '{60, 256, 1500, MAX_FRAME_BYTES};
    int unsigned drops_expected = 0;
    exact_setup();

    $display("[%0d] frames of tenants never configured", cycle);
    foreach (lengths[i]) begin
      send_exact(DIR_OUT, lengths[i], 9);
      send_exact(DIR_IN, lengths[i], 12);
      drops_expected += 2;
      if (free_pages != PAGE_COUNT_W'(PAGES)) begin
        fail($sformatf("%0d pages free after refused frames", free_pages));
      end
    end
    if (bufull_drops != drops_expected) begin
      fail($sformatf("%0d frames dropped as BUF_FULL, expected %0d", bufull_drops, drops_expected));
    end
    check_accounting("unconfigured tenants");

    $display("[%0d] tenant 9 configured, then its frames are kept", cycle);
    set_tenant(9, 0, 64);
    send_exact(DIR_OUT, 1500, 9);
    send_exact(DIR_IN, 3000, 9);
    drain(100000);
    check_accounting("tenant 9 configured");

    $display("[%0d] reset, then a frame of tenant 9 in the first cycle", cycle);
    apply_reset(2);
    send_exact(DIR_OUT, 1500, 9);
    drops_expected++;
    if (bufull_drops != drops_expected) fail("tenant 9 kept a frame after reset");
    check_accounting("after reset");

    $display("[%0d] TENANT_SET after reset admits tenant 9 again", cycle);
    set_tenant(9, 0, 64);
    send_exact(DIR_OUT, 1500, 9);
    drain(100000);
    if (bufull_drops != drops_expected) fail("tenant 9 refused after its TENANT_SET");
    check_accounting("tenant 9 configured again");
  endtask

  task automatic test_first_cell_spread();
    int unsigned total = 0;
    small_frames = 1;
    bad_percent = 0;
    truncate_percent = 0;
    stored_ready_percent = 100;
    require_line_rate = 1;
    configure_tenants();
    $display("[%0d] 64-byte frames from both writers", cycle);
    run_traffic(frames_per_writer, 8);
    drain(100000);
    foreach (first_cells[b]) total += first_cells[b];
    for (int b = 0; b < BANKS; b++) begin
      $display("first cells in bank %0d: %0d of %0d", b, first_cells[b], total);
      if (first_cells[b] * 8 < total) fail($sformatf("bank %0d takes under 1/8 of first cells", b));
    end
    if (first_cell_misplaced != 0) begin
      fail($sformatf(
           "%0d first cells not written in the bank the page rule gives", first_cell_misplaced));
    end
    if (total < 2 * frames_per_writer * 9 / 10) fail("too few first cells seen");
    check_accounting("first-cell spread");
  endtask

  task automatic test_saturate();
    line_pacing = 0;
    bad_percent = 0;
    truncate_percent = 0;
    configure_tenants();
    $display("[%0d] saturated traffic", cycle);
    measuring = 1;
    run_traffic(frames_per_writer, 8);
    drain(200000);
    measuring = 0;
    check_accounting("after saturated traffic");
  endtask


  // Count first-grant collisions and second passes; the counts steer no check
  int unsigned double_first_grants;
  int unsigned second_pass[2];
  int unsigned both_second_pass;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pkt_buf.u_xbar.first_found[0] && dut.u_pkt_buf.u_xbar.first_found[1]
          && dut.u_pkt_buf.u_xbar.first_grant[0] == dut.u_pkt_buf.u_xbar.first_grant[1]) begin
        double_first_grants++;
      end
      for (int k = 0; k < 2; k++) begin
        if (!dut.u_pkt_buf.u_xbar.first_accepted[k] && dut.u_pkt_buf.u_xbar.second_found[k]) begin
          second_pass[k]++;
        end
      end
      if (!dut.u_pkt_buf.u_xbar.first_accepted[0] && dut.u_pkt_buf.u_xbar.second_found[0]
          && !dut.u_pkt_buf.u_xbar.first_accepted[1] && dut.u_pkt_buf.u_xbar.second_found[1]) begin
        both_second_pass++;
      end
    end
  end

  // Every output keeps eight cells of four banks wanted, so both banks often grant one output
  task automatic test_xbar_double_grant();
    hold_pool = 1;
    $display("[%0d] lane 0 writes %0d cells", cycle, 2 * XBAR_TEST_PAGES);
    foreach (xbar_cells[c]) begin
      xbar_cells[c] = random_cell();
      @(negedge clk);
      lane_wr[0].valid = 1'b1;
      lane_wr[0].page = page_t'(c / 2);
      lane_wr[0].cell_sel = c % 2;
      lane_wr[0].data = xbar_cells[c];
      #4;
      while (!lane_wr[0].ready) begin
        @(negedge clk);
        #4;
      end
    end
    @(negedge clk);
    lane_wr[0].valid = 1'b0;
    repeat (4) @(negedge clk);

    $display("[%0d] all eight outputs read those cells for %0d rounds", cycle, xbar_round_count);
    xbar_go = 1;
    wait (xbar_readers_done == XBAR_OUTPUTS);
    xbar_go = 0;
    $display(
        "[%0d] %0d cells read, %0d first-grant collisions, second passes %0d and %0d, both %0d",
        cycle, cells_checked, double_first_grants, second_pass[0], second_pass[1],
        both_second_pass);
    if (double_first_grants == 0 || second_pass[0] == 0 || second_pass[1] == 0) begin
      fail("no first-grant collision resolved by a second pass in each bank");
    end
  endtask

  // Watchdog
  initial begin
    if (!$value$plusargs("cycles=%d", watchdog_cycles)) watchdog_cycles = 400000;
    wait (cycle > watchdog_cycles);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("frames=%d", frames_per_writer)) frames_per_writer = 300;
    if (!$value$plusargs("rounds=%d", xbar_round_count)) xbar_round_count = 400;
    pressure = $test$plusargs("pressure");
    live_limit = pressure ? 2 * PAGES : LIVE_PAGE_LIMIT;
    take_percent = pressure ? 2 : 50;
    line_pacing = !pressure;
    bad_percent = 5;
    truncate_percent = 2;
    stored_ready_percent = pressure ? 100 : 80;
    tenant_cfg.valid = 1'b0;
    tenant_cfg.tenant = '0;
    tenant_cfg.cfg = '0;
    reserve_out = PAGE_COUNT_W'(RESERVE_RESET);
    reserve_in = PAGE_COUNT_W'(RESERVE_RESET);
    reset_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] test %s", cycle, test_name);

    case (test_name)
      "random": test_random();
      "minimums": test_minimums();
      "reset": test_reset();
      "quota": test_quota();
      "half_split": test_half_split();
      "shared_min": test_shared_min();
      "unconfigured": test_unconfigured();
      "first_cell_spread": test_first_cell_spread();
      "saturate": test_saturate();
      "xbar_double_grant": test_xbar_double_grant();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (measured_cycles != 0) begin
      $display("cell reads per cycle %0.3f, cell writes per cycle %0.3f over %0d cycles",
               real'(bank_reads) / real'(measured_cycles),
               real'(bank_writes) / real'(measured_cycles), measured_cycles);
    end
    $display("frames %0d/%0d, packets released %0d, cells checked %0d, written back %0d",
             frames_sent[0], frames_sent[1], packets_released, cells_checked, cells_written_back);
    $display("writer tready low cycles: %0d and %0d", g_source[0].tready_low,
             g_source[1].tready_low);
    if (require_line_rate && (g_source[0].tready_low + g_source[1].tready_low) != 0) begin
      fail("a writer held the stream at line rate");
    end
    if (cells_checked == 0) fail("no traffic checked");
    if (test_name != "xbar_double_grant" && frames_sent[0] + frames_sent[1] == 0)
      fail("no frame sent");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
