// Commit and egress testbench

module tb;

  import mcx_pkg::*;

  localparam int unsigned SA_SLOTS = 6;
  localparam int unsigned TB_TENANTS = 4;
  localparam int unsigned MAX_PACKETS = 4096;

  typedef enum int {
    KIND_OUT_LANE,
    KIND_IN_LANE,
    KIND_BYPASS_NET,
    KIND_HOST,
    KIND_DROP
  } kind_e;

  typedef struct {
    kind_e        kind;
    logic         is_sa;
    slot_t        slot;
    tenant_t      tenant;
    dir_e         dir;
    int unsigned  chain;
    int unsigned  lane;
    int unsigned  length;
    int unsigned  out_length;
    logic         cut_ok;
    logic         icv_ok;
    logic         pad_ok;
    seq_t         seq;
    int unsigned  window;
    drop_reason_e reason;
    dest_e        dest;
    page_t        head;
    page_t        tail;
    int unsigned  pages;
    tag_t         tag;
    logic         version;
    longint       lane_finished;
    int unsigned  lane_hold;
    longint       released_at;
    longint       started_at;
    logic         sent;
    logic         freed;
    longint       sent_at;
    longint       freed_at;
    int           host_status;
  } packet_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;

  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------------------------
  // Design

  mcx_tag_if dispatch ();
  mcx_lane_done_if lane_done[LANES] ();
  mcx_seq_commit_if seq ();
  mcx_release_if net_release ();
  mcx_release_if host_release ();
  mcx_unpin_if unpin ();
  mcx_stat_if stat ();
  mcx_page_free_if drop_free ();
  mcx_page_free_if net_free ();
  mcx_page_free_if host_free ();
  mcx_cell_rd_if net_rd ();
  mcx_cell_rd_if host_rd ();
  mcx_link_if net_link ();
  mcx_link_if host_link ();

  logic [DIRS-1:0] unsent_valid;
  logic [DIRS-1:0][PKT_LEN_W+1:0] unsent_bytes;

  logic [DATA_W-1:0] net_tdata;
  logic [BEAT_BYTES-1:0] net_tkeep;
  logic net_tlast;
  logic [NET_OUT_USER_W-1:0] net_tuser;
  logic net_tvalid;
  logic net_tready;
  logic [DATA_W-1:0] host_tdata;
  logic [BEAT_BYTES-1:0] host_tkeep;
  logic host_tlast;
  logic [HOST_OUT_USER_W-1:0] host_tuser;
  logic host_tvalid;
  logic host_tready;

  mcx_commit dut (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .lane_done(lane_done),
      .seq(seq),
      .net_release(net_release),
      .host_release(host_release),
      .unpin(unpin),
      .stat(stat),
      .drop_free(drop_free),
      .unsent_valid(unsent_valid),
      .unsent_bytes(unsent_bytes)
  );

  mcx_egress #(
      .HOST(1'b0)
  ) net_egress (
      .clk(clk),
      .rst_n(rst_n),
      .release_in(net_release),
      .cell_rd(net_rd),
      .link(net_link),
      .page_free(net_free),
      .tdata(net_tdata),
      .tkeep(net_tkeep),
      .tlast(net_tlast),
      .tuser(net_tuser),
      .tvalid(net_tvalid),
      .tready(net_tready)
  );

  mcx_egress #(
      .HOST(1'b1)
  ) host_egress (
      .clk(clk),
      .rst_n(rst_n),
      .release_in(host_release),
      .cell_rd(host_rd),
      .link(host_link),
      .page_free(host_free),
      .tdata(host_tdata),
      .tkeep(host_tkeep),
      .tlast(host_tlast),
      .tuser(host_tuser),
      .tvalid(host_tvalid),
      .tready(host_tready)
  );

  // ---------------------------------------------------------------------------------------------
  // Knobs

  int unsigned packet_target = 1500;
  int unsigned stream_ready_pct = 80;
  int unsigned xbar_grant_pct = 70;
  int unsigned seq_ready_pct = 80;
  int unsigned free_ready_pct = 80;
  int unsigned lane_delay_max = 40;
  int unsigned lane_cell_gap_max = 4;
  int unsigned dispatch_gap_max = 3;
  longint watchdog = 400000;
  bit check_no_gap = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("%0t cycle %0d: %s", $time, cycle, message);
  endtask

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scoreboard

  packet_t packets[MAX_PACKETS];
  int unsigned packet_count = 0;
  int unsigned chain_expect[$][int unsigned];
  int unsigned expected_sent[int unsigned][$];
  int unsigned stat_expect[longint];
  longint stat_order[SA_SLOTS][$];
  int unsigned unpin_expect[longint];
  int unsigned head_owner[int unsigned];
  int unsigned accounted = 0;
  longint unsent_expect[DIRS];
  longint unsent_seen[DIRS];

  // Replay window rule, one copy for the expected outcome and one for the answering model
  localparam int unsigned EXPECT_WINDOW = 0;
  localparam int unsigned SERVER_WINDOW = 1;

  seq_t window_top[2][SA_SLOTS] = '{default: '{default: '0}};
  bit window_seen[longint];

  function automatic bit window_check_set(input int unsigned copy, input int unsigned slot,
                                          input seq_t seq_number, input int unsigned size);
    longint key;
    key = (longint'(copy) << 48) | (longint'(slot) << 40) | longint'(seq_number[39:0]);
    if (window_top[copy][slot] >= seq_t'(size) &&
        seq_number <= window_top[copy][slot] - seq_t'(size)) begin
      return 1'b1;
    end
    if (window_seen.exists(key)) begin
      return 1'b1;
    end
    window_seen[key] = 1'b1;
    if (seq_number > window_top[copy][slot]) begin
      window_top[copy][slot] = seq_number;
    end
    return 1'b0;
  endfunction

  function automatic longint stat_key(input tenant_t tenant, input dir_e dir, input logic known,
                                      input slot_t slot, input logic sent,
                                      input drop_reason_e reason, input pkt_len_t length,
                                      input pkt_len_t out_length);
    return {tenant, dir, known, known ? slot : slot_t'(0), sent, reason, length, out_length};
  endfunction

  // Work out what must happen to a packet, in dispatch order
  function automatic void predict(input int unsigned id);
    packet_t p;
    logic sent;
    drop_reason_e reason;
    p = packets[id];
    sent = 1'b1;
    reason = DROP_NONE;
    if (p.kind == KIND_DROP) begin
      sent   = 1'b0;
      reason = p.reason;
    end else if (p.kind == KIND_IN_LANE) begin
      if (!p.icv_ok) begin
        sent   = 1'b0;
        reason = DROP_ICV;
      end else if (!p.pad_ok) begin
        sent   = 1'b0;
        reason = DROP_PADDING;
      end else if (window_check_set(EXPECT_WINDOW, p.slot, p.seq, p.window)) begin
        sent   = 1'b0;
        reason = DROP_REPLAY;
      end
    end
    packets[id].sent   = sent;
    packets[id].reason = reason;
    if (sent) begin
      expected_sent[p.chain*2+(p.dest==DEST_HOST)].push_back(id);
    end
    stat_expect[stat_key(p.tenant, p.dir, p.is_sa, p.slot, sent, reason, pkt_len_t'(p.length),
                         pkt_len_t'(p.out_length))]++;
    if (p.is_sa) begin
      stat_order[p.slot].push_back(stat_key(p.tenant, p.dir, p.is_sa, p.slot, sent, reason,
                                            pkt_len_t'(p.length), pkt_len_t'(p.out_length)));
      unpin_expect[{p.slot, p.version}]++;
    end
    unsent_expect[p.dir] += p.length;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Packet buffer model

  page_t page_pool[$];
  page_t link_next[PAGES];
  int unsigned page_packet[PAGES];
  int unsigned page_index[PAGES];
  bit cell_written[PAGES][2];

  function automatic logic [CELL_W-1:0] cell_pattern(input int unsigned id,
                                                     input int unsigned cell_number);
    logic [CELL_W-1:0] data;
    for (int word = 0; word < CELL_W / 32; word++) begin
      data[word*32+:32] = {id[15:0], cell_number[7:0], word[7:0]};
    end
    return data;
  endfunction

  function automatic void write_cell(input int unsigned id, input int unsigned cell_number);
    page_t page;
    page = packets[id].head;
    for (int i = 0; i < cell_number / 2; i++) begin
      page = link_next[page];
    end
    cell_written[page][cell_number%2] = 1'b1;
  endfunction

  function automatic int unsigned cells_of(input int unsigned bytes);
    return (bytes + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Dispatch

  int unsigned next_seq[SA_SLOTS];
  logic sa_version[SA_SLOTS];
  int unsigned lane_jobs[LANES][$];
  time handshake_time = 0;
  logic dispatch_taken = 1'b0;
  tag_t taken_tag;
  logic [LANES-1:0] lane_taken = '0;

  // Handshakes as the edge takes them, read by the drivers mid-cycle
  always @(posedge clk) begin
    dispatch_taken <= dispatch.valid && dispatch.ready;
    taken_tag <= dispatch.free_tag;
  end

  function automatic int unsigned sa_chain(input int unsigned slot);
    return slot;
  endfunction

  function automatic int unsigned tenant_chain(input tenant_t tenant, input dir_e dir);
    return SLOTS + {dir, tenant};
  endfunction

  // Fill in the rest of a packet of the given kind
  function automatic packet_t make_packet(input kind_e kind, input int unsigned slot,
                                          input int unsigned length);
    packet_t p;
    p.kind = kind;
    p.is_sa = 1'b0;
    p.slot = '0;
    p.seq = '0;
    p.host_status = HOST_STATUS_BYPASS;
    p.version = 1'b0;
    p.sent = 1'b0;
    p.freed = 1'b0;
    p.sent_at = -1;
    p.freed_at = -1;
    p.tag = '0;
    p.length = length;
    p.tenant = tenant_t'(slot % TB_TENANTS);
    p.icv_ok = 1'b1;
    p.pad_ok = 1'b1;
    p.cut_ok = 1'b1;
    p.reason = DROP_NONE;
    p.window = 64;
    p.lane_finished = -1;
    p.lane_hold = 0;
    p.released_at = -1;
    p.started_at = -1;
    case (kind)
      KIND_OUT_LANE: begin
        p.is_sa = 1'b1;
        p.dir = DIR_OUT;
        p.dest = DEST_NET;
        p.out_length = length + 38 + $urandom_range(35);
        p.cut_ok = !chance(15);
      end
      KIND_IN_LANE: begin
        p.is_sa = 1'b1;
        p.dir = DIR_IN;
        p.dest = DEST_HOST;
        p.out_length = length > 120 ? length - 40 - $urandom_range(30) : length - 20;
        p.icv_ok = !chance(10);
        p.pad_ok = !chance(5);
        p.seq = seq_t'(next_seq[slot]);
        if (chance(10) && next_seq[slot] > 2) begin
          p.seq = seq_t'(next_seq[slot] - 1 -
                         $urandom_range(next_seq[slot] > 100 ? 99 : next_seq[slot] - 2));
        end else begin
          next_seq[slot] += 1 + $urandom_range(2);
        end
        p.host_status = HOST_STATUS_DECRYPTED;
      end
      KIND_BYPASS_NET: begin
        p.dir = DIR_OUT;
        p.dest = DEST_NET;
        p.out_length = length;
      end
      KIND_HOST: begin
        p.dir = chance(50) ? DIR_OUT : DIR_IN;
        p.dest = DEST_HOST;
        p.out_length = length;
        p.host_status = p.dir == DIR_OUT ? HOST_STATUS_EXC_NULL_SA : HOST_STATUS_BYPASS;
      end
      default: begin
        p.is_sa = chance(50);
        p.dir = slot % 2 == 0 ? DIR_OUT : DIR_IN;
        p.dest = DEST_NONE;
        p.out_length = length;
        p.reason = p.is_sa ? (chance(50) ? DROP_REPLAY : DROP_HARD_LIFE) : DROP_UNKNOWN_SPI;
      end
    endcase
    if (p.is_sa) begin
      p.slot = slot_t'(slot);
      p.chain = sa_chain(slot);
      p.version = sa_version[slot];
    end else begin
      p.chain = tenant_chain(p.tenant, p.dir);
    end
    p.lane = $urandom_range(LANES - 1);
    return p;
  endfunction

  // Give a packet its pages and hand it to commit
  task automatic send_packet(input packet_t p, output int unsigned id);
    int unsigned pages;
    page_t page;
    pages = (p.length > p.out_length ? p.length : p.out_length);
    pages = (pages + PAGE_BYTES - 1) / PAGE_BYTES;
    while (page_pool.size() < pages) begin
      @(posedge clk);
    end
    id = packet_count++;
    p.pages = pages;
    for (int i = 0; i < pages; i++) begin
      page = page_pool.pop_front();
      if (i == 0) begin
        p.head = page;
      end else begin
        link_next[p.tail] = page;
      end
      p.tail = page;
      page_packet[page] = id;
      page_index[page] = i;
      cell_written[page][0] = 1'b0;
      cell_written[page][1] = 1'b0;
    end
    link_next[p.tail] = page_t'($urandom);
    packets[id] = p;
    if (p.kind == KIND_BYPASS_NET || p.kind == KIND_HOST || p.kind == KIND_DROP) begin
      for (int cell_number = 0; cell_number < cells_of(p.out_length); cell_number++) begin
        write_cell(id, cell_number);
      end
    end
    predict(id);

    // Drive mid-cycle, away from the clock edge, back to back after a handshake
    if ($time != handshake_time) begin
      @(negedge clk);
    end
    dispatch.valid = 1'b1;
    dispatch.chain_is_sa = p.is_sa;
    dispatch.chain_slot = p.slot;
    dispatch.tenant = p.tenant;
    dispatch.dir = p.dir;
    dispatch.sa = sa_t'(p.slot);
    dispatch.sa_valid = p.is_sa;
    dispatch.version = p.version;
    dispatch.dest = p.dest;
    dispatch.host_status = host_status_e'(p.host_status);
    dispatch.drop_reason = p.reason == DROP_NONE || p.kind != KIND_DROP ? DROP_NONE : p.reason;
    dispatch.to_lane = p.kind == KIND_OUT_LANE || p.kind == KIND_IN_LANE;
    dispatch.lane = lane_t'(p.lane);
    dispatch.cut_through_ok = p.cut_ok;
    dispatch.head = p.head;
    dispatch.tail = p.tail;
    dispatch.pages = PAGE_COUNT_W'(p.pages);
    dispatch.length = pkt_len_t'(p.length);
    dispatch.out_length = pkt_len_t'(p.out_length);
    dispatch.seq = p.seq;
    dispatch.window = WINDOW_SIZE_W'(p.window);
    // The handshake is seen mid-cycle and completes at the next edge
    do begin
      @(negedge clk);
    end while (!dispatch_taken);
    packets[id].tag = taken_tag;
    dispatch.valid = 1'b0;
    handshake_time = $time;
    head_owner[p.head] = id;
    if (p.kind == KIND_OUT_LANE || p.kind == KIND_IN_LANE) begin
      lane_jobs[p.lane].push_back(id);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Lanes: one packet at a time, cells in order, result held until taken

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always @(posedge clk) begin
      lane_taken[lane] <= lane_done[lane].done_valid && lane_done[lane].done_ready;
    end

    initial begin
      int unsigned id;
      int unsigned cells;
      lane_done[lane].done_valid = 1'b0;
      lane_done[lane].progress_valid = 1'b0;
      lane_done[lane].done = '0;
      lane_done[lane].progress_tag = '0;
      lane_done[lane].progress_cells = '0;
      wait (rst_n);
      forever begin
        @(negedge clk);
        if (lane_jobs[lane].size() == 0) begin
          continue;
        end
        id = lane_jobs[lane].pop_front();
        cells = cells_of(packets[id].out_length);
        repeat (3 + packets[id].lane_hold + $urandom_range(lane_delay_max)) @(negedge clk);
        for (int cell_number = 0; cell_number < cells; cell_number++) begin
          write_cell(id, cell_number);
          if (packets[id].cut_ok && packets[id].kind == KIND_OUT_LANE) begin
            lane_done[lane].progress_valid = 1'b1;
            lane_done[lane].progress_tag   = packets[id].tag;
            lane_done[lane].progress_cells = (PAGE_COUNT_W + 1)'(cell_number + 1);
            @(negedge clk);
            lane_done[lane].progress_valid = 1'b0;
          end
          repeat ($urandom_range(lane_cell_gap_max)) @(negedge clk);
          if (test_name == "commit_short_overtake" && packets[id].length > 8000) begin
            repeat (6) @(negedge clk);
          end
        end
        lane_done[lane].done_valid = 1'b1;
        lane_done[lane].done.tag = packets[id].tag;
        lane_done[lane].done.icv_ok = packets[id].icv_ok;
        lane_done[lane].done.pad_ok = packets[id].pad_ok;
        lane_done[lane].done.out_length = pkt_len_t'(packets[id].out_length);
        lane_done[lane].done.next_header = 8'd4;
        lane_done[lane].done.tail = packets[id].tail;
        do begin
          @(negedge clk);
        end while (!lane_taken[lane]);
        lane_done[lane].done_valid = 1'b0;
        packets[id].lane_finished  = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Replay unit model: answers in order after a few cycles

  typedef struct {
    longint due;
    bit     replay;
  } answer_t;

  answer_t answers[$];
  int unsigned replay_slots[$];

  // Drive first, then look at what the next edge takes
  always @(negedge clk) begin
    seq.req_ready  = rst_n && chance(seq_ready_pct);
    seq.resp_valid = 1'b0;
    if (rst_n) begin
      if (answers.size() > 0 && answers[0].due <= cycle) begin
        seq.resp_valid  = 1'b1;
        seq.resp_replay = answers[0].replay;
        void'(answers.pop_front());
      end
      if (seq.req_valid && seq.req_ready) begin
        answer_t answer;
        replay_slots.push_back(int'(seq.req_slot));
        if (int'(seq.req_slot) >= SA_SLOTS) begin
          fail($sformatf("replay request for slot %0d", seq.req_slot));
        end else begin
          answer.replay =
              window_check_set(SERVER_WINDOW, seq.req_slot, seq.req_seq, seq.req_window);
          answer.due = cycle + 1 + $urandom_range(5);
          if (answers.size() > 0 && answers[$].due > answer.due) begin
            answer.due = answers[$].due;
          end
          answers.push_back(answer);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Crossbar, link and free models for each egress

  typedef struct {
    longint      due;
    int unsigned slot;
    page_t       page;
    logic        cell_number;
  } cell_read_t;

  task automatic serve_port(input bit host);
    cell_read_t pending[$];
    bit in_flight[8];
    page_t link_queue[$];
    longint link_due[$];
    forever begin
      logic [7:0] ack;
      logic resp_valid;
      cell_read_t resp;
      logic link_resp_valid;
      page_t link_resp;

      // Drive and look mid-cycle, at what the next edge will take
      @(negedge clk);
      if (host) begin
        host_link.rd_ready = rst_n && chance(check_no_gap ? 100 : 80);
      end else begin
        net_link.rd_ready = rst_n && chance(check_no_gap ? 100 : 80);
      end
      ack = '0;
      resp_valid = 1'b0;
      link_resp_valid = 1'b0;
      if (!rst_n) begin
        continue;
      end

      // Grant one waiting slot
      if (chance(xbar_grant_pct)) begin
        logic [7:0] asking;
        asking = host ? host_rd.req_valid : net_rd.req_valid;
        for (int offset = 0; offset < 8; offset++) begin
          int unsigned s;
          // Oldest first when the crossbar is not loaded, any slot otherwise
          s = check_no_gap ? (offset + (host ? host_rd.req_head : net_rd.req_head)) % 8 :
              (offset + $urandom_range(7)) % 8;
          if (asking[s] && !in_flight[s]) begin
            cell_read_t read;
            read.slot = s;
            read.page = host ? host_rd.req_page[s] : net_rd.req_page[s];
            read.cell_number = host ? host_rd.req_cell[s] : net_rd.req_cell[s];
            read.due = cycle + 2 + (check_no_gap ? 0 : $urandom_range(4));
            if (!cell_written[read.page][read.cell_number]) begin
              fail($sformatf(
                   "%s egress read page %0d cell %0d before it was written",
                   host ? "host" : "net",
                   read.page,
                   read.cell_number
                   ));
            end
            in_flight[s] = 1'b1;
            pending.push_back(read);
            ack[s] = 1'b1;
            break;
          end
        end
      end

      // Return one cell, in any order
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].due <= cycle) begin
          resp = pending[i];
          resp_valid = 1'b1;
          pending.delete(i);
          in_flight[resp.slot] = 1'b0;
          break;
        end
      end

      // Link reads answer in order
      if (host ? host_link.rd_valid && host_link.rd_ready :
          net_link.rd_valid && net_link.rd_ready) begin
        link_queue.push_back(link_next[host?host_link.rd_page : net_link.rd_page]);
        link_due.push_back(cycle + 1 + (check_no_gap ? 0 : $urandom_range(2)));
      end
      if (link_queue.size() > 0 && link_due[0] <= cycle) begin
        link_resp_valid = 1'b1;
        link_resp = link_queue.pop_front();
        void'(link_due.pop_front());
      end

      // Answers for this cycle
      if (host) begin
        host_rd.req_ack = ack;
        host_rd.resp_valid = resp_valid;
        host_link.rd_resp_valid = link_resp_valid;
      end else begin
        net_rd.req_ack = ack;
        net_rd.resp_valid = resp_valid;
        net_link.rd_resp_valid = link_resp_valid;
      end
      if (resp_valid) begin
        logic [CELL_W-1:0] data;
        data = cell_pattern(page_packet[resp.page], page_index[resp.page] * 2 + resp.cell_number);
        if (host) begin
          host_rd.resp_slot = 3'(resp.slot);
          host_rd.resp_data = data;
        end else begin
          net_rd.resp_slot = 3'(resp.slot);
          net_rd.resp_data = data;
        end
      end
      if (link_resp_valid) begin
        if (host) begin
          host_link.rd_next = link_resp;
        end else begin
          net_link.rd_next = link_resp;
        end
      end
    end
  endtask

  initial begin
    net_rd.req_ack = '0;
    net_rd.resp_valid = 1'b0;
    host_rd.req_ack = '0;
    host_rd.resp_valid = 1'b0;
    net_link.rd_ready = 1'b0;
    net_link.rd_resp_valid = 1'b0;
    host_link.rd_ready = 1'b0;
    host_link.rd_resp_valid = 1'b0;
    fork
      serve_port(1'b0);
      serve_port(1'b1);
    join_none
  end

  // Page chains come back once, whole
  task automatic check_free(input string port, input page_t head, input page_t tail,
                            input int unsigned pages, input dir_e dir);
    int unsigned id;
    page_t page;
    if (!head_owner.exists(head)) begin
      fail($sformatf("%s freed unknown chain at page %0d", port, head));
      return;
    end
    id = head_owner[head];
    head_owner.delete(head);
    if (tail != packets[id].tail || pages != packets[id].pages || dir != packets[id].dir) begin
      fail($sformatf("%s freed packet %0d with tail %0d pages %0d", port, id, tail, pages));
    end
    if (packets[id].sent == (port == "drop")) begin
      fail($sformatf("packet %0d freed by %s", id, port));
    end
    packets[id].freed = 1'b1;
    packets[id].freed_at = cycle;
    page = packets[id].head;
    for (int i = 0; i < packets[id].pages; i++) begin
      page_pool.push_back(page);
      page = link_next[page];
    end
    accounted++;
  endtask

  always @(negedge clk) begin
    drop_free.ready = rst_n && chance(free_ready_pct);
    net_free.ready  = rst_n && chance(free_ready_pct);
    host_free.ready = rst_n && chance(free_ready_pct);
    if (drop_free.valid && drop_free.ready) begin
      check_free("drop", drop_free.head, drop_free.tail, drop_free.pages, drop_free.dir);
    end
    if (net_free.valid && net_free.ready) begin
      check_free("net", net_free.head, net_free.tail, net_free.pages, net_free.dir);
    end
    if (host_free.valid && host_free.ready) begin
      check_free("host", host_free.head, host_free.tail, host_free.pages, host_free.dir);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stream sinks

  int unsigned frames_seen = 0;

  task automatic check_frame(input bit host, input logic [DATA_W-1:0] beats[$],
                             input int unsigned bytes, input logic [HOST_OUT_USER_W-1:0] user);
    int unsigned id;
    int unsigned first;
    packet_t p;
    id = beats[0][31:16];
    if (id >= packet_count) begin
      fail($sformatf("%s frame with unknown packet id %0d", host ? "host" : "net", id));
      return;
    end
    p = packets[id];
    // Order holds per chain on each port
    if (expected_sent[p.chain*2+host].size() == 0) begin
      fail($sformatf("packet %0d sent but not expected on chain %0d", id, p.chain));
      return;
    end
    first = expected_sent[p.chain*2+host][0];
    if (first != id) begin
      fail($sformatf("chain %0d sent packet %0d before packet %0d", p.chain, id, first));
      return;
    end
    void'(expected_sent[p.chain*2+host].pop_front());
    if (host != (p.dest == DEST_HOST)) begin
      fail($sformatf("packet %0d left on the wrong port", id));
    end
    if (bytes != p.out_length) begin
      fail($sformatf("packet %0d left with %0d bytes, expected %0d", id, bytes, p.out_length));
    end
    for (int beat = 0; beat < beats.size(); beat++) begin
      logic [CELL_W-1:0] cell_number;
      logic [DATA_W-1:0] expected;
      cell_number = cell_pattern(id, beat / 2);
      expected = beat % 2 ? cell_number[CELL_W-1:DATA_W] : cell_number[DATA_W-1:0];
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (beat * BEAT_BYTES + b < bytes && beats[beat][b*8+:8] !== expected[b*8+:8]) begin
          fail($sformatf("packet %0d beat %0d byte %0d differs", id, beat, b));
          return;
        end
      end
    end
    if (host) begin
      host_out_user_t host_user;
      host_user = user;
      // The SA is named only for decrypted packets
      if (host_user.tenant != p.tenant ||
          host_user.sa_valid != (p.is_sa && p.host_status == HOST_STATUS_DECRYPTED) ||
          (p.host_status != HOST_STATUS_DECRYPTED && host_user.sa != '0) ||
          host_user.status != host_status_e'(p.host_status)) begin
        fail($sformatf("packet %0d host sideband wrong", id));
      end
    end else if (user[TENANT_W-1:0] != p.tenant) begin
      fail($sformatf("packet %0d network tenant wrong", id));
    end
    packets[id].sent_at = cycle;
    frames_seen++;
  endtask

  task automatic sink(input bit host);
    logic [DATA_W-1:0] beats[$];
    int unsigned bytes;
    bit in_frame;
    bit was_valid;
    logic [HOST_OUT_USER_W-1:0] user;
    in_frame = 1'b0;
    was_valid = 1'b0;
    bytes = 0;
    forever begin
      @(negedge clk);
      if (host) begin
        host_tready = rst_n && chance(stream_ready_pct);
      end else begin
        net_tready = rst_n && chance(stream_ready_pct);
      end
      if (!rst_n) begin
        continue;
      end
      if (host ? host_tvalid && host_tready : net_tvalid && net_tready) begin
        logic [BEAT_BYTES-1:0] keep;
        keep = host ? host_tkeep : net_tkeep;
        if (!in_frame) begin
          beats.delete();
          bytes = 0;
          user  = host ? host_tuser : HOST_OUT_USER_W'(net_tuser);
        end
        beats.push_back(host ? host_tdata : net_tdata);
        bytes += $countones(keep);
        in_frame = 1'b1;
        if (host ? host_tlast : net_tlast) begin
          check_frame(host, beats, bytes, user);
          in_frame = 1'b0;
        end
      end else if (check_no_gap && in_frame && !(host ? host_tvalid : net_tvalid)) begin
        int unsigned id;
        id = beats[0][31:16];
        if (packets[id].started_at >= 0 && packets[id].lane_finished >= 0 &&
            packets[id].lane_finished + 4 < packets[id].started_at) begin
          fail($sformatf("stored packet %0d paused inside the frame", id));
        end
      end
    end
  endtask

  initial begin
    net_tready  = 1'b0;
    host_tready = 1'b0;
    fork
      sink(1'b0);
      sink(1'b1);
    join_none
  end

  // Find the latest network packet on a tag that has not yet been released or started
  function automatic int latest_on_tag(input tag_t tag, input bit started);
    for (int id = packet_count - 1; id >= 0 && id + 300 >= packet_count; id--) begin
      if (packets[id].tag == tag && packets[id].dest == DEST_NET &&
          (started ? packets[id].started_at : packets[id].released_at) < 0) begin
        return id;
      end
    end
    return -1;
  endfunction

  // Note when a packet is released to the network egress, and when the egress starts it
  always @(posedge clk) begin
    if (rst_n && net_release.valid && net_release.ready) begin
      int id;
      id = latest_on_tag(net_release.tag, 1'b0);
      if (id >= 0) packets[id].released_at = cycle;
    end
    if (rst_n && net_release.started) begin
      int id;
      id = latest_on_tag(net_release.started_tag, 1'b1);
      if (id >= 0) packets[id].started_at = cycle;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counter, unpin and in-flight monitors

  int unsigned stats_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (stat.valid) begin
        longint key;
        key = stat_key(
          stat.update.tenant,
          stat.update.dir,
          stat.update.sa_known,
          stat.update.slot,
          stat.update.sent,
          stat.update.drop_reason,
          stat.update.length,
          stat.update.out_length
        );
        if (!stat_expect.exists(key) || stat_expect[key] == 0) begin
          fail($sformatf(
               "unexpected counter update tenant %0d dir %0d slot %0d sent %0d reason %0d",
               stat.update.tenant,
               stat.update.dir,
               stat.update.slot,
               stat.update.sent,
               stat.update.drop_reason
               ));
        end else begin
          stat_expect[key]--;
        end

        // Count the packets of one SA in the order they were dispatched
        if (stat.update.sa_known && int'(stat.update.slot) < SA_SLOTS) begin
          if (stat_order[stat.update.slot].size() == 0 ||
              stat_order[stat.update.slot][0] != key) begin
            fail($sformatf("slot %0d counted a packet out of dispatch order", stat.update.slot));
          end else begin
            void'(stat_order[stat.update.slot].pop_front());
          end
        end
        stats_seen++;
      end
      if (unpin.valid) begin
        longint key;
        key = {unpin.slot, unpin.version};
        if (!unpin_expect.exists(key) || unpin_expect[key] == 0) begin
          fail($sformatf("unexpected unpin of slot %0d", unpin.slot));
        end else begin
          unpin_expect[key]--;
        end
      end
      for (int dir = 0; dir < DIRS; dir++) begin
        if (unsent_valid[dir]) begin
          unsent_seen[dir] += unsent_bytes[dir];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Coverage of the link hazards

  int unsigned link_bypass_hits = 0;
  int unsigned empty_pool_waits = 0;
  int unsigned same_cycle_retire_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.link_valid && dut.u_link.link_bypass) begin
        link_bypass_hits++;
      end
      if (dispatch.valid && !dispatch.free_valid) begin
        empty_pool_waits++;
      end
      if (dut.link_valid && dut.u_tags.live[dut.tail.tag] &&
          dut.u_tags.gen[dut.tail.tag] == dut.tail.gen &&
          dut.u_tags.key[dut.tail.tag] == dut.link_key && !dut.u_tags.retired[dut.tail.tag] &&
          dut.u_tags.retire_set[dut.tail.tag]) begin
        same_cycle_retire_hits++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic random_traffic(input int unsigned count, input int unsigned slots);
    for (int n = 0; n < count; n++) begin
      packet_t p;
      int unsigned id;
      int unsigned pick;
      int unsigned slot;
      int unsigned length;
      pick   = $urandom_range(99);
      slot   = $urandom_range(slots - 1);
      length = chance(3) ? 8000 + $urandom_range(1000) : 60 + $urandom_range(1400);
      if (pick < 35) begin
        p = make_packet(KIND_OUT_LANE, slot - slot % 2, length);
      end else if (pick < 65) begin
        p = make_packet(KIND_IN_LANE, slot | 1, length);
      end else if (pick < 77) begin
        p = make_packet(KIND_BYPASS_NET, slot, length);
      end else if (pick < 89) begin
        p = make_packet(KIND_HOST, slot, length);
      end else begin
        p = make_packet(KIND_DROP, slot, length);
      end
      send_packet(p, id);
      repeat ($urandom_range(dispatch_gap_max)) @(posedge clk);
      if (n % 500 == 499) begin
        $display("%0d packets dispatched, %0d accounted", n + 1, accounted);
      end
    end
  endtask

  task automatic test_short_overtake();
    packet_t p;
    int unsigned jumbo;
    int unsigned a;
    int unsigned b;
    stream_ready_pct = 40;
    lane_delay_max = 0;
    p = make_packet(KIND_BYPASS_NET, 0, 9000);
    send_packet(p, jumbo);
    p = make_packet(KIND_OUT_LANE, 2, 9000);
    p.lane = 0;
    p.cut_ok = 1'b1;
    send_packet(p, a);
    p = make_packet(KIND_OUT_LANE, 2, 100);
    p.lane = 1;
    send_packet(p, b);
    wait (packets[b].lane_finished >= 0);
    $display("short packet %0d written at cycle %0d, long packet %0d still being written", b,
             packets[b].lane_finished, a);
    if (packets[a].lane_finished >= 0) begin
      fail("long packet finished before the short one, the case was not set up");
    end
  endtask

  task automatic test_icv_fail_after_later_verified();
    packet_t p;
    int unsigned first;
    int unsigned second;
    int unsigned again;
    p = make_packet(KIND_IN_LANE, 3, 1200);
    p.icv_ok = 1'b0;
    p.pad_ok = 1'b1;
    p.lane = 0;
    p.seq = 500;
    lane_delay_max = 0;
    send_packet(p, first);
    p = make_packet(KIND_IN_LANE, 3, 200);
    p.icv_ok = 1'b1;
    p.pad_ok = 1'b1;
    p.lane = 1;
    p.seq = 501;
    send_packet(p, second);
    p = make_packet(KIND_IN_LANE, 3, 200);
    p.icv_ok = 1'b1;
    p.pad_ok = 1'b1;
    p.lane = 2;
    p.seq = 501;
    send_packet(p, again);
    wait (packets[second].lane_finished >= 0);
    if (packets[first].lane_finished >= 0) begin
      fail("failing packet finished first, the case was not set up");
    end
    $display("later packet %0d verified at cycle %0d while packet %0d is in its lane", second,
             packets[second].lane_finished, first);
    wait (packets[first].freed && packets[second].freed && packets[again].freed);

    // Give the last beat a few cycles, because a chain is freed once its cells are read
    for (int wait_cycles = 0; wait_cycles < 8 && packets[second].sent_at < 0; wait_cycles++) begin
      @(posedge clk);
    end
    if (packets[second].sent_at < 0) begin
      fail("verified packet was freed but never left");
    end else if (packets[second].sent_at < packets[first].freed_at) begin
      fail("verified packet left before the failing packet ahead of it was dropped");
    end
    $display("failing packet dropped at cycle %0d, later packet sent at cycle %0d",
             packets[first].freed_at, packets[second].sent_at);
  endtask

  // Hold the first packet of one SA in its lane until the packets behind it are written, then
  // check that they follow it to egress no more than two cycles apart
  task automatic test_one_sa_back_to_back();
    localparam int unsigned ROUNDS = 40;
    localparam int unsigned FOLLOWERS = 6;
    localparam int unsigned RELEASE_GAP = 2;
    int unsigned widest;
    stream_ready_pct = 100;
    xbar_grant_pct = 100;
    free_ready_pct = 100;
    lane_delay_max = 0;
    lane_cell_gap_max = 0;
    dispatch_gap_max = 0;
    widest = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned ids[FOLLOWERS+1];

      // Dispatch a held packet and its followers, each written before the first
      for (int n = 0; n <= FOLLOWERS; n++) begin
        packet_t p;
        p = make_packet(KIND_OUT_LANE, 0, 20 + $urandom_range(20));
        p.out_length = p.length + 38;
        p.cut_ok = 1'b0;
        p.lane = n == 0 ? 0 : 1 + (n - 1) % (LANES - 1);
        p.lane_hold = n == 0 ? 40 : 0;
        send_packet(p, ids[n]);
      end
      wait (packets[ids[FOLLOWERS]].sent_at >= 0);

      // Check the release gaps behind the held packet
      for (int n = 1; n <= FOLLOWERS; n++) begin
        int unsigned gap;
        if (packets[ids[n]].lane_finished > packets[ids[0]].lane_finished) begin
          fail($sformatf("round %0d: packet %0d was written after the held packet", round, ids[n]));
        end
        gap = int'(packets[ids[n]].released_at - packets[ids[n-1]].released_at);
        if (gap > widest) widest = gap;
        if (gap > RELEASE_GAP) begin
          fail($sformatf(
               "round %0d: packet %0d released %0d cycles after its predecessor", round, ids[n], gap
               ));
        end
      end
    end
    $display("%0d rounds of %0d written packets behind a held one, widest release gap %0d cycles",
             ROUNDS, FOLLOWERS, widest);
  endtask

  // Find the next tag of a pick, round robin from the tag after the last one picked
  function automatic int unsigned round_robin_next(input int unsigned last, input bit ready[TAGS]);
    for (int offset = 1; offset <= TAGS; offset++) begin
      int unsigned tag;
      tag = (last + offset) % TAGS;
      if (ready[tag]) begin
        return tag;
      end
    end
    return TAGS;
  endfunction

  // Hold the replay checks while inbound packets of four SAs finish out of tag order, so two tags
  // fill the pick's out and stage registers and the other two wait on either side of the last pick
  task automatic test_pick_round_robin();
    localparam int unsigned COUNT = 4;
    localparam int unsigned PICK_CYCLES = 3;
    int unsigned holds[COUNT] = '{0, 70, 25, 70};
    int unsigned ids[COUNT];
    int unsigned by_finish[$];
    int unsigned expected[$];
    int unsigned tag_owner[int unsigned];
    bit ready[TAGS];
    int unsigned last;
    bit wrapped;
    seq_ready_pct = 0;
    lane_delay_max = 0;
    lane_cell_gap_max = 0;
    dispatch_gap_max = 0;

    // Dispatch one packet per SA, each on a lane of its own
    for (int n = 0; n < COUNT; n++) begin
      packet_t p;
      p = make_packet(KIND_IN_LANE, n, 100);
      p.icv_ok = 1'b1;
      p.pad_ok = 1'b1;
      p.lane = n;
      p.lane_hold = holds[n];
      send_packet(p, ids[n]);
      tag_owner[packets[ids[n]].tag] = ids[n];
    end

    // Wait for every lane, then order the packets by the cycle their results were taken
    for (int n = 0; n < COUNT; n++) begin
      wait (packets[ids[n]].lane_finished >= 0);
    end
    repeat (20) @(posedge clk);
    if (replay_slots.size() != 0) begin
      fail("a replay check was taken while the checks were held");
    end
    foreach (ids[n]) by_finish.push_back(ids[n]);
    by_finish.sort() with (packets[item].lane_finished);
    for (int n = 1; n < 3; n++) begin
      if (packets[by_finish[n]].lane_finished <
          packets[by_finish[n-1]].lane_finished + PICK_CYCLES) begin
        fail("the first three lane results were too close together, the case was not set up");
      end
    end

    // Model the pick: the first two results each find it idle, the others wait for the held checks
    ready = '{default: 1'b0};
    last = TAGS - 1;
    wrapped = 1'b0;
    for (int n = 0; n < COUNT; n++) begin
      int unsigned tag;
      for (int k = n; k < (n < 2 ? n + 1 : COUNT); k++) begin
        ready[packets[by_finish[k]].tag] = 1'b1;
      end
      tag = round_robin_next(last, ready);
      wrapped |= n >= 2 && tag < last;
      expected.push_back(tag_owner[tag]);
      ready[tag] = 1'b0;
      last = tag;
    end
    if (!wrapped) begin
      fail("no waiting tag lay behind the last pick, the case was not set up");
    end

    // Release the checks and compare the order of the SAs they name
    seq_ready_pct = 100;
    wait (replay_slots.size() == COUNT);
    for (int n = 0; n < COUNT; n++) begin
      $display("commit %0d: slot %0d, expected packet %0d of slot %0d on tag %0d", n,
               replay_slots[n], expected[n], packets[expected[n]].slot, packets[expected[n]].tag);
      if (replay_slots[n] != int'(packets[expected[n]].slot)) begin
        fail($sformatf("commit %0d named slot %0d, expected slot %0d", n, replay_slots[n],
                       packets[expected[n]].slot));
      end
    end
  endtask

  // Slow lanes so every tag is in use, few chains so tags come back to the chains they left
  task automatic test_tag_reuse();
    lane_delay_max   = 400;
    dispatch_gap_max = 0;
    stream_ready_pct = 95;
    xbar_grant_pct   = 95;
    for (int n = 0; n < 3000; n++) begin
      packet_t p;
      int unsigned id;
      if (n % 3 == 0) begin
        p = make_packet(KIND_OUT_LANE, 0, 60 + $urandom_range(200));
      end else begin
        p = make_packet(chance(70) ? KIND_BYPASS_NET : KIND_DROP, 0, 60 + $urandom_range(100));
      end
      send_packet(p, id);
      if (n % 500 == 499) begin
        $display("%0d packets dispatched, %0d accounted", n + 1, accounted);
      end
    end
  endtask

  // Wait for every packet to be accounted, then check the books
  task automatic finish_test();
    longint start;
    start = cycle;
    while (accounted < packet_count || stats_seen < packet_count) begin
      @(posedge clk);
      if (cycle - start > watchdog) begin
        fail($sformatf("drain stalled: %0d of %0d packets accounted", accounted, packet_count));
        break;
      end
    end
    repeat (100) @(posedge clk);
    foreach (expected_sent[chain]) begin
      if (expected_sent[chain].size() != 0) begin
        fail($sformatf("chain %0d still owes %0d packets", chain, expected_sent[chain].size()));
      end
    end
    foreach (stat_expect[key]) begin
      if (stat_expect[key] != 0) begin
        fail($sformatf("%0d counter updates missing for key %0h", stat_expect[key], key));
      end
    end
    foreach (unpin_expect[key]) begin
      if (unpin_expect[key] != 0) begin
        fail($sformatf("%0d unpins missing for key %0h", unpin_expect[key], key));
      end
    end
    for (int dir = 0; dir < DIRS; dir++) begin
      if (unsent_seen[dir] != unsent_expect[dir]) begin
        fail($sformatf(
             "direction %0d returned %0d unsent bytes, expected %0d",
             dir,
             unsent_seen[dir],
             unsent_expect[dir]
             ));
      end
    end
    if ($countones(dut.u_tags.live) != 0 || dut.pool_count != TAGS) begin
      fail($sformatf("tags leaked: %0d live, %0d free", $countones(dut.u_tags.live), dut.pool_count));
    end
    if (page_pool.size() != PAGES) begin
      fail($sformatf("pages leaked: %0d of %0d back", page_pool.size(), PAGES));
    end
    $display(
        "%0d packets, %0d frames, %0d link bypasses, %0d same-cycle retires, %0d empty-pool waits",
        packet_count, frames_seen, link_bypass_hits, same_cycle_retire_hits, empty_pool_waits);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "commit_random";
    end
    void'($value$plusargs("packets=%d", packet_target));
    void'($value$plusargs("ready=%d", stream_ready_pct));
    if ($test$plusargs("no_gap")) begin
      check_no_gap = 1'b1;
      stream_ready_pct = 100;
      xbar_grant_pct = 100;
      free_ready_pct = 100;
    end
    for (int page = 0; page < PAGES; page++) begin
      page_pool.push_back(page_t'(page));
    end
    for (int slot = 0; slot < SA_SLOTS; slot++) begin
      next_seq[slot]   = 1;
      sa_version[slot] = slot[0];
    end
    dispatch.valid = 1'b0;
    $display("test %s", test_name);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "commit_random": random_traffic(packet_target, SA_SLOTS);
      "commit_tag_reuse_empty_pool": test_tag_reuse();
      "commit_short_overtake": test_short_overtake();
      "commit_icv_fail_after_later_verified": test_icv_fail_after_later_verified();
      "commit_one_sa_back_to_back": test_one_sa_back_to_back();
      "commit_pick_round_robin": test_pick_round_robin();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();

    if (test_name == "commit_tag_reuse_empty_pool" &&
        (empty_pool_waits == 0 || same_cycle_retire_hits == 0 || link_bypass_hits == 0)) begin
      fail("the tag reuse case was not reached");
    end
    if (test_name == "commit_short_overtake" &&
        packets[2].started_at >= 0 && packets[1].started_at > packets[2].started_at) begin
      fail("short packet started before the long one");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog));
    #(2 * watchdog * 4);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $finish;
  end

endmodule
