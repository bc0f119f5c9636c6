// Scheduler and dispatch testbench

module tb;

  import mcx_pkg::*;

  localparam int unsigned MAX_WEIGHT_SUM = 30;
  localparam int unsigned TICK = 1024;
  localparam int unsigned WINDOW = 65536;
  localparam int unsigned MAX_TICKS = 1024;
  localparam int unsigned PROGRESS_BOUND = 16500;
  localparam int unsigned L3_OFFSET = 14;
  localparam int unsigned WINDOW_BITS = 64;

  typedef struct {
    int unsigned  id;
    page_t        page;
    tenant_t      tenant;
    dir_e         dir;
    int unsigned  length;
    action_e      action;
    drop_reason_e drop_reason;
    slot_t        slot;
    logic [31:0]  seq_low;
    l3_e          l3;
    int unsigned  vlans;
    ip_addr_t     dst_addr;
    logic         fragment;
    logic         route_unread;
    default_e     tenant_default;
    int unsigned  frame_length;
  } packet_t;

  // SA configuration as the context server returns it
  typedef struct {
    logic        valid;
    tenant_t     tenant;
    dir_e        dir;
    mode_e       mode;
    logic        natt;
    logic        esn;
    logic        deleted;
    ip_addr_t    tunnel_src;
    ip_addr_t    tunnel_dst;
    logic [63:0] bytes_hard;
    logic [63:0] packets_hard;
    logic [63:0] bytes_soft;
  } sa_model_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  mcx_tenant_cfg_if tenant_cfg ();
  mcx_enq_if enq ();
  mcx_list_op_if list_op ();
  mcx_desc_if retry ();
  mcx_ctx_rd_if ctx ();
  mcx_seq_dispatch_if seq ();
  mcx_life_if life ();
  mcx_tag_if tag ();
  mcx_lane_job_if lane[LANES] ();

  logic [15:0] drr_quantum;
  logic [23:0] inflight_out;
  logic [23:0] inflight_in;
  logic return_valid;
  dir_e return_dir;
  pkt_len_t return_length;
  logic flush_valid;
  tenant_t flush_tenant;
  logic flush_drained;
  logic flush_unlooked_valid;
  tenant_t flush_unlooked_tenant;
  dir_e flush_unlooked_dir;
  logic commit_valid;
  tenant_t commit_tenant;
  logic desc_read;

  mcx_sched dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .drr_quantum          (drr_quantum),
      .inflight_out         (inflight_out),
      .inflight_in          (inflight_in),
      .tenant_cfg           (tenant_cfg),
      .enq                  (enq),
      .list_op              (list_op),
      .retry                (retry),
      .ctx                  (ctx),
      .seq                  (seq),
      .life                 (life),
      .tag                  (tag),
      .lane                 (lane),
      .return_valid         (return_valid),
      .return_dir           (return_dir),
      .return_length        (return_length),
      .flush_valid          (flush_valid),
      .flush_tenant         (flush_tenant),
      .flush_drained        (flush_drained),
      .flush_unlooked_valid (flush_unlooked_valid),
      .flush_unlooked_tenant(flush_unlooked_tenant),
      .flush_unlooked_dir   (flush_unlooked_dir),
      .commit_valid         (commit_valid),
      .commit_tenant        (commit_tenant),
      .desc_read            (desc_read)
  );

  // Test state
  string test_name;
  int unsigned errors = 0;
  longint cycle = 0;
  longint watchdog = 2_000_000;
  int unsigned tag_ready_pct = 95;
  int unsigned lane_ready_pct = 90;
  int unsigned retry_ready_pct = 80;
  int unsigned egress_bytes_per_cycle = 0;

  packet_t packets[PAGES];
  default_e tenant_defaults[TENANTS];
  logic page_busy[PAGES];
  page_t free_pages[$];
  int unsigned next_id = 0;
  int unsigned handed = 0;
  int unsigned enqueued = 0;
  int unsigned retried = 0;
  logic cap_model = 1'b0;

  // Expected order per queue, per MSHR list and per pending list
  int unsigned queue_order[QUEUES][$];
  int unsigned mshr_order[MSHRS][$];
  int unsigned pending_order[TENANTS][$];

  // Reference state of SAs, written from the rules and never read from the design
  sa_model_t sa_table[SLOTS];
  seq_t model_seq[SLOTS];
  life_count_t model_life[SLOTS];
  logic replay_slot[SLOTS];
  seq_t window_top[SLOTS];

  // Arrays behind the servers, written only by the design's take and write ports
  seq_t server_seq[SLOTS];
  seq_t server_lease[SLOTS];

  // Lease writes of the sequencing unit, for the tests that turn the lease model on. Writes are
  // answered in order after lease_latency cycles. A read that finds half of the acknowledged lease
  // or less left queues a renewal, and a fill acknowledges no number until its write is answered.
  logic lease_model = 1'b0;
  int unsigned lease_length = 64;
  int unsigned lease_latency = 2000;
  int unsigned lease_latency_slot[SLOTS];
  logic lease_open[SLOTS];
  logic lease_hold[SLOTS];
  seq_t lease_asked[SLOTS];
  slot_t lease_queue_slot[$];
  longint lease_queue_due[$];
  logic lease_fill_pulse = 1'b0;
  slot_t lease_fill_pulse_slot = '0;
  logic lease_done_pulse = 1'b0;
  slot_t lease_done_pulse_slot = '0;
  int unsigned lease_renewals = 0;

  // Packets of a held fill in arrival order, until its lease write is answered
  int unsigned hold_order[SLOTS][$];
  tenant_t hold_tenant[SLOTS];
  slot_t mshr_slot_model[MSHRS];
  life_count_t server_life[SLOTS];

  // Fairness and rate records
  longint tenant_bytes[DIRS][TENANTS];
  longint tick_bytes[MAX_TICKS][DIRS][TENANTS];
  int unsigned ticks = 0;
  longint last_served[QUEUES];
  longint dir_bytes[DIRS];

  // Return queue standing for commit and egress
  int unsigned returns_dir[$];
  int unsigned returns_length[$];
  longint returns_due[$];
  int unsigned egress_credit[DIRS];
  int unsigned return_delay = 20;

  // ---------------------------------------------------------------------------------------
  // Servers

  // Context: two cycles after the request
  crypto_ctx_t ctx_pipe[2];
  logic ctx_valid_pipe[2];
  always @(posedge clk) begin
    ctx_valid_pipe[0] <= rst_n && ctx.req_valid;
    ctx_valid_pipe[1] <= rst_n && ctx_valid_pipe[0];
    ctx_pipe[1] <= ctx_pipe[0];
    if (ctx.req_valid) begin
      ctx_pipe[0] <= build_ctx(ctx.req_slot);
    end
  end
  assign ctx.resp_valid = ctx_valid_pipe[1];
  assign ctx.resp_ctx   = ctx_pipe[1];

  function automatic crypto_ctx_t build_ctx(slot_t slot);
    crypto_ctx_t value;
    value = '0;
    value.cfg.valid = sa_table[slot].valid;
    value.cfg.tenant = sa_table[slot].tenant;
    value.cfg.dir = sa_table[slot].dir;
    value.cfg.mode = sa_table[slot].mode;
    value.cfg.natt = sa_table[slot].natt;
    value.cfg.esn = sa_table[slot].esn;
    value.cfg.window = 11'(WINDOW_BITS);
    value.cfg.spi = spi_of(slot);
    value.cfg.ttl = 8'd64;
    value.cfg.dscp = 6'(slot);
    value.cfg.udp_src_port = 16'd4500;
    value.cfg.udp_dst_port = 16'd4500;
    value.cfg.tunnel_src = sa_table[slot].tunnel_src;
    value.cfg.salt = 32'h5a170000 | 32'(slot);
    value.cfg.suite = SUITE_GCM256;
    value.cfg.tunnel_dst = sa_table[slot].tunnel_dst;
    value.deleted = sa_table[slot].deleted;
    value.limits.bytes_hard = sa_table[slot].bytes_hard;
    value.limits.packets_hard = sa_table[slot].packets_hard;
    value.limits.bytes_soft = sa_table[slot].bytes_soft;
    for (int k = 0; k < AES_ROUND_KEYS; k++) begin
      value.round_keys[k] = {96'h0, 16'(slot), 16'(k)};
    end
    return value;
  endfunction

  // Outbound reads and lifetime reads answer on the next cycle, and writes are seen from the next
  // cycle. Inbound pre-checks are held off at random and answered three cycles after acceptance.
  int unsigned window_ready_pct = 70;
  logic window_free;
  logic check_pipe_valid[3];
  seq_t check_pipe_seq[3];
  logic check_pipe_replay[3];

  assign seq.req_ready = rst_n && (seq.req_dir == DIR_OUT || window_free);
  assign seq.lease_fill_valid = lease_fill_pulse;
  assign seq.lease_fill_slot = lease_fill_pulse_slot;
  assign seq.lease_done_valid = lease_done_pulse;
  assign seq.lease_done_slot = lease_done_pulse_slot;
  assign seq.resp_valid = check_pipe_valid[2];
  assign seq.resp_check_seq = check_pipe_seq[2];
  assign seq.resp_replay = check_pipe_replay[2];

  always @(posedge clk) begin
    window_free <= ($urandom % 100) < window_ready_pct;
    life.resp_valid <= rst_n && life.req_valid;
    for (int k = 2; k > 0; k--) begin
      check_pipe_valid[k]  <= rst_n && check_pipe_valid[k-1];
      check_pipe_seq[k]    <= check_pipe_seq[k-1];
      check_pipe_replay[k] <= check_pipe_replay[k-1];
    end
    check_pipe_valid[0] <= rst_n && seq.req_valid && seq.req_dir == DIR_IN && seq.req_ready;
    if (seq.req_valid && seq.req_dir == DIR_IN) begin
      check_pipe_seq[0] <= infer_seq(
          window_top[seq.req_slot], int'(seq.req_window), seq.req_esn, seq.req_seq_low
      );
      check_pipe_replay[0] <= precheck_replay(seq.req_slot, seq.req_seq_low);
    end
    lease_done_pulse <= 1'b0;
    for (int k = 0; k < lease_queue_due.size(); k++) begin
      if (lease_queue_due[k] <= cycle) begin
        lease_answered(lease_queue_slot[k]);
        lease_queue_slot.delete(k);
        lease_queue_due.delete(k);
        break;
      end
    end
    if (seq.req_valid && seq.req_dir == DIR_OUT) begin
      if (lease_model && !lease_open[seq.req_slot] &&
          server_lease[seq.req_slot] - server_seq[seq.req_slot] <= seq_t'(lease_length / 2)) begin
        open_lease(seq.req_slot, server_lease[seq.req_slot] + seq_t'(lease_length));
        lease_renewals++;
      end
      seq.resp_seq <= server_seq[seq.req_slot];
      seq.resp_lease_end <= server_lease[seq.req_slot];
      seq.resp_lease_pending <= lease_open[seq.req_slot];
    end
    if (life.req_valid) begin
      life.resp_count <= server_life[life.req_slot];
    end
    if (seq.take_valid) begin
      server_seq[seq.take_slot] <= seq.take_next;
    end
    if (life.write_valid) begin
      server_life[life.write_slot] <= life.write_count;
    end
    if (!rst_n) begin
      for (int k = 0; k < 3; k++) check_pipe_valid[k] <= 1'b0;
    end
  end

  function automatic void open_lease(slot_t slot, seq_t asked);
    lease_open[slot]  = 1'b1;
    lease_asked[slot] = asked;
    lease_queue_slot.push_back(slot);
    lease_queue_due.push_back(
        cycle + longint'(lease_latency_slot[slot] != 0 ? lease_latency_slot[slot] : lease_latency));
  endfunction

  // The answered end applies from now, and a held fill joins its tenant queue
  function automatic void lease_answered(slot_t slot);
    server_lease[slot] = lease_asked[slot];
    lease_open[slot]   = 1'b0;
    lease_done_pulse <= 1'b1;
    lease_done_pulse_slot <= slot;
    if (lease_hold[slot]) begin
      lease_hold[slot] = 1'b0;
      while (hold_order[slot].size() != 0) begin
        queue_order[{hold_tenant[slot], DIR_OUT}].push_back(hold_order[slot].pop_front());
      end
    end
  endfunction

  // Lease write of a fill: no number of the slot is acknowledged until it is answered
  task automatic fill_lease(slot_t slot, tenant_t tenant);
    @(negedge clk);
    server_lease[slot] = server_seq[slot];
    lease_hold[slot]   = 1'b1;
    hold_tenant[slot]  = tenant;
    open_lease(slot, server_seq[slot] + seq_t'(lease_length));
    lease_fill_pulse = 1'b1;
    lease_fill_pulse_slot = slot;
    @(negedge clk);
    lease_fill_pulse = 1'b0;
  endtask

  // Full sequence number from its low half and the window top
  function automatic seq_t infer_seq(seq_t top, int unsigned window, logic esn, logic [31:0] low);
    logic [31:0] top_high;
    logic [31:0] top_low;
    logic [31:0] floor;
    if (!esn) return {32'h0, low};
    top_high = top[63:32];
    top_low = top[31:0];
    floor = top_low - 32'(window) + 32'd1;
    if (top_low >= 32'(window - 1)) return {low >= floor ? top_high : top_high + 32'd1, low};
    return {low >= floor ? top_high - 32'd1 : top_high, low};
  endfunction

  // The replay slots hold every odd number as already received
  function automatic logic precheck_replay(slot_t slot, logic [31:0] low);
    return replay_slot[slot] && low[0];
  endfunction

  function automatic spi_t spi_of(slot_t slot);
    return 32'hc0000000 | 32'(slot);
  endfunction

  function automatic int unsigned l3_offset_of(packet_t p);
    return L3_OFFSET + 4 * p.vlans;
  endfunction

  function automatic int unsigned insert_offset_of(packet_t p);
    return l3_offset_of(p) + (p.l3 == L3_IPV4 ? 20 : 40);
  endfunction

  function automatic sa_t sa_index_of(slot_t slot);
    return sa_t'(3 * int'(slot) + 7);
  endfunction

  // Frame length at egress: the outer IP header, UDP, ESP header and IV go in front of the
  // payload, and padding to a 4-byte boundary with pad length, next header and ICV after it
  function automatic int unsigned expected_out_length(packet_t p, drop_reason_e reason);
    sa_model_t   sa;
    int unsigned start;
    int unsigned payload;
    int unsigned pad;
    int unsigned outer;
    if (takes_default(p)) return p.frame_length;
    if (p.action != ACTION_APPLY || p.dir != DIR_OUT || reason != DROP_NONE) return p.length;
    sa = sa_table[p.slot];
    start = sa.mode == MODE_TRANSPORT ? insert_offset_of(p) : l3_offset_of(p);
    payload = p.length - start;
    pad = (4 - (payload + 2) % 4) % 4;
    outer = sa.mode == MODE_TUNNEL4 ? 20 : (sa.mode == MODE_TUNNEL6 ? 40 : 0);
    return start + outer + (sa.natt ? UDP_HDR_BYTES : 0) + ESP_HDR_BYTES + IV_BYTES + payload +
        pad + ESP_TRAILER_BYTES + ICV_BYTES;
  endfunction

  // Commit tags, taken in turn
  tag_t next_tag = '0;
  assign tag.free_valid = 1'b1;
  assign tag.free_tag   = next_tag;
  always @(posedge clk) begin
    tag.ready <= ($urandom % 100) < tag_ready_pct;
  end

  // Lanes drain one block a cycle
  int unsigned lane_blocks[LANES];
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane[l].queued_blocks = 8'(lane_blocks[l] > 255 ? 255 : lane_blocks[l]);
    always @(posedge clk) begin
      lane[l].ready <= ($urandom % 100) < lane_ready_pct;
      if (rst_n && lane[l].valid && lane[l].ready) begin
        lane_blocks[l] <= lane_blocks[l] + (int'(lane[l].job.length) + 15) / 16;
        check_job(l, lane[l].job, lane[l].keys);
      end else if (lane_blocks[l] > 0) begin
        lane_blocks[l] <= lane_blocks[l] - 1;
      end
    end
  end

  always @(posedge clk) begin
    retry.ready <= ($urandom % 100) < retry_ready_pct;
  end

  // ---------------------------------------------------------------------------------------
  // Checks

  int unsigned lengths_checked[4];
  int unsigned fragments_seen[4];
  int unsigned fragments_protected = 0;
  int unsigned routes_defaulted = 0;
  int unsigned routes_protected = 0;
  int unsigned flushed[2][DIRS];
  int unsigned unlooked[DIRS];
  int unsigned busy_tags[TENANTS];
  int unsigned commits_tenant[$];
  longint commits_due[$];
  int unsigned commit_delay = 30;
  int unsigned life_writes_checked = 0;
  tenant_t slot_tenant[SLOTS];
  int unsigned tag_packet[TAGS];
  int unsigned lane_of_tag[TAGS];
  seq_t seq_of_tag[TAGS];
  int unsigned templates_checked[4];
  int unsigned handed_slot[SLOTS];

  // Outbound sequencing reads per slot, and the slots whose packets must read nothing
  int unsigned out_reads[SLOTS];
  int unsigned protected_slot[SLOTS];
  bit no_read_slot[SLOTS];
  int unsigned reasons_seen[DROP_REASONS];
  int unsigned stray_reads = 0;

  // Longest time between two handoffs of one tenant
  int gap_tenant = -1;
  longint gap_last = 0;
  longint gap_max = 0;

  // Gaps between dispatches of one slot, and per-slot order where SAs of one queue may pass
  // each other at a lease end
  int gap_slot = -1;
  longint gap_slot_last = 0;
  longint gap_slot_max = 0;
  longint wait_slot_max = 0;
  longint enqueue_cycle[int unsigned];
  logic slot_order_only = 1'b0;
  int unsigned slot_order[SLOTS][$];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check_job(int unsigned l, lane_job_t job, key_material_t keys);
    packet_t p;
    p = packets[tag_packet[job.tag]];
    if (lane_of_tag[job.tag] != l) begin
      fail($sformatf(
           "job of tag %0d on lane %0d, tag named lane %0d", job.tag, l, lane_of_tag[job.tag]));
    end
    if (job.head != p.page || int'(job.length) != p.length) begin
      fail($sformatf("job of tag %0d names page %0d length %0d", job.tag, job.head, job.length));
    end
    if (keys.round_keys[1] != {96'h0, 16'(p.slot), 16'(1)} || !keys.aes256) begin
      fail($sformatf("job of tag %0d carries keys of another SA", job.tag));
    end
    if (p.dir == DIR_OUT) check_template(p, job, seq_of_tag[job.tag]);
  endfunction

  // Outer headers, lengths and patch values of an outbound job
  function automatic void check_template(packet_t p, lane_job_t job, seq_t number);
    sa_model_t sa;
    logic [7:0] bytes[HDR_TEMPLATE_BYTES];
    int unsigned payload;
    int unsigned pad;
    int unsigned esp_total;
    int unsigned udp;
    int unsigned outer;
    int unsigned protocol;
    int unsigned sum;
    int unsigned at;
    string what;
    sa = sa_table[p.slot];
    for (int i = 0; i < HDR_TEMPLATE_BYTES; i++) bytes[i] = job.hdr_template[8*i+:8];

    // ESP payload is the inner packet (tunnel) or what follows the IP header (transport)
    payload = p.length - (sa.mode == MODE_TRANSPORT ? insert_offset_of(p) : l3_offset_of(p));
    pad = (4 - (payload + 2) % 4) % 4;
    esp_total = ESP_HDR_BYTES + IV_BYTES + payload + pad + ESP_TRAILER_BYTES + ICV_BYTES;
    udp = sa.natt ? UDP_HDR_BYTES : 0;
    protocol = sa.natt ? 17 : 50;
    what = "";

    case (sa.mode)
      MODE_TUNNEL4: begin
        outer = 22;
        if ({bytes[0], bytes[1]} != 16'h0800 || bytes[2] != 8'h45) what = "IPv4 version";
        if ({bytes[4], bytes[5]} != 16'(20 + udp + esp_total)) what = "IPv4 total length";
        if (bytes[10] != 8'd64 || bytes[11] != 8'(protocol)) what = "IPv4 TTL or protocol";
        sum = 0;
        for (int i = 0; i < 10; i++) sum += {bytes[2+2*i], bytes[3+2*i]};
        sum = (sum & 16'hffff) + (sum >> 16);
        sum = (sum & 16'hffff) + (sum >> 16);
        if (sum != 16'hffff) what = "IPv4 header checksum";
        if (job.next_header != (p.l3 == L3_IPV6 ? 8'd41 : 8'd4)) what = "next header";
      end
      MODE_TUNNEL6: begin
        outer = 42;
        if ({bytes[0], bytes[1]} != 16'h86dd || bytes[2][7:4] != 4'h6) what = "IPv6 version";
        if ({bytes[6], bytes[7]} != 16'(udp + esp_total)) what = "IPv6 payload length";
        if (bytes[8] != 8'(protocol) || bytes[9] != 8'd64) what = "IPv6 next header or hop limit";
        for (int i = 0; i < 16; i++) begin
          if (bytes[26+i] != sa.tunnel_dst[127-8*i-:8]) what = "IPv6 destination";
        end
        if (job.next_header != (p.l3 == L3_IPV6 ? 8'd41 : 8'd4)) what = "next header";
      end
      default: begin
        outer = 0;
        if (job.next_header != 8'(protocol)) what = "transport protocol patch";
        if (job.strip_offset != offset_t'(insert_offset_of(p))) what = "transport insert offset";
        if (job.ip_len_offset != offset_t'(l3_offset_of(p) + (p.l3 == L3_IPV6 ? 4 : 2))) begin
          what = "IP length offset";
        end
      end
    endcase

    // UDP encapsulation, then SPI, sequence number and IV
    at = outer;
    if (sa.natt) begin
      if ({bytes[at+4], bytes[at+5]} != 16'(UDP_HDR_BYTES + esp_total)) what = "UDP length";
      if ({bytes[at+6], bytes[at+7]} != 16'h0000) what = "UDP checksum";
      at += UDP_HDR_BYTES;
    end
    if ({bytes[at], bytes[at+1], bytes[at+2], bytes[at+3]} != spi_of(p.slot)) what = "SPI";
    if ({bytes[at+4], bytes[at+5], bytes[at+6], bytes[at+7]} != number[31:0]) what = "sequence";
    for (int i = 0; i < 8; i++) begin
      if (bytes[at+8+i] != number[63-8*i-:8]) what = "IV";
    end
    if (int'(job.hdr_len) != outer + udp + ESP_HDR_BYTES + IV_BYTES) what = "header length";
    if (job.seq != number || job.nonce != {32'h5a170000 | 32'(p.slot), number}) what = "nonce";

    if (what != "") begin
      fail($sformatf(
           "packet %0d slot %0d mode %0d: %s differs in the lane job", p.id, p.slot, sa.mode, what
           ));
    end
    templates_checked[sa.natt?3 : (sa.mode==MODE_TUNNEL4?0 : (sa.mode==MODE_TUNNEL6?1 : 2))]++;
  endfunction

  // An outbound fragment under a transport SA that passed the ownership check is never
  // protected and takes the tenant default, and so is a frame with an unread routing header
  // when the SA adds a UDP header
  function automatic logic takes_default(packet_t p);
    sa_model_t sa;
    sa = sa_table[p.slot];
    return p.action == ACTION_APPLY && p.dir == DIR_OUT &&
        (p.fragment || (p.route_unread && sa.natt)) && sa.valid && sa.tenant == p.tenant &&
        sa.mode == MODE_TRANSPORT;
  endfunction

  // Expected outcome of the dispatch checks, in the order of the specification
  function automatic drop_reason_e expected_reason(packet_t p, output seq_t number);
    sa_model_t   sa;
    life_count_t count;
    number = '0;
    if (p.action != ACTION_APPLY) begin
      return p.action == ACTION_DROP ? p.drop_reason : DROP_NONE;
    end
    sa = sa_table[p.slot];
    count = model_life[p.slot];
    if (sa.valid && sa.tenant != p.tenant) return DROP_OWNERSHIP;
    if (takes_default(p)) begin
      return p.tenant_default == DEFAULT_BYPASS || p.tenant_default == DEFAULT_EXCEPTION ?
          DROP_NONE : DROP_DEFAULT;
    end
    if (p.dir == DIR_IN) begin
      if (sa.tunnel_dst != p.dst_addr) return DROP_DST_MISMATCH;
    end
    if (!sa.valid || sa.deleted || sa.dir != p.dir) return DROP_SA_INVALID;
    if (count.hard_expired) return DROP_HARD_LIFE;
    if (p.dir == DIR_IN) begin
      number = infer_seq(window_top[p.slot], WINDOW_BITS, sa.esn, p.seq_low);
      if (precheck_replay(p.slot, p.seq_low)) return DROP_REPLAY;
      return DROP_NONE;
    end
    number = model_seq[p.slot];
    if (sa.esn ? number == '0 : number[63:32] != '0) begin
      model_life[p.slot].hard_expired = 1'b1;
      return DROP_SEQ_OVERFLOW;
    end
    if ((sa.bytes_hard != 0 && count.bytes + 64'(p.length) > sa.bytes_hard) ||
        (sa.packets_hard != 0 && count.packets + 1 > sa.packets_hard)) begin
      model_life[p.slot].hard_expired = 1'b1;
      return DROP_HARD_LIFE;
    end
    model_seq[p.slot] = number + 1;
    model_life[p.slot].bytes = count.bytes + 64'(p.length);
    model_life[p.slot].packets = count.packets + 1;
    if (sa.bytes_soft != 0 && count.bytes + 64'(p.length) >= sa.bytes_soft) begin
      model_life[p.slot].soft_raised = 1'b1;
    end
    return DROP_NONE;
  endfunction

  function automatic dest_e expected_dest(packet_t p, drop_reason_e reason);
    if (reason != DROP_NONE) return DEST_NONE;
    if (p.action == ACTION_EXCEPTION || p.dir == DIR_IN) return DEST_HOST;
    if (takes_default(p) && p.tenant_default == DEFAULT_EXCEPTION) return DEST_HOST;
    return DEST_NET;
  endfunction

  always @(posedge clk) begin
    if (rst_n && tag.valid && tag.ready) begin
      handoff();
    end
    if (rst_n && retry.valid && retry.ready) begin
      retried_one();
    end
  end

  task automatic handoff();
    packet_t p;
    int unsigned queue;
    logic from_pending;
    logic pinned;
    logic protect;
    logic fragment_exit;
    drop_reason_e reason;
    seq_t number;
    if (!page_busy[tag.head]) begin
      fail($sformatf("tag names page %0d, which holds no packet", tag.head));
      return;
    end
    p = packets[tag.head];
    queue = {p.tenant, p.dir};
    if (cap_model) sa_order_check(p);
    if (p.action == ACTION_APPLY && p.dir == DIR_OUT && tag.to_lane &&
        tag.seq >= server_lease[p.slot]) begin
      fail($sformatf(
           "packet %0d slot %0d: sequence %0d at or past the acknowledged lease end %0d",
           p.id,
           p.slot,
           tag.seq,
           server_lease[p.slot]
           ));
    end
    from_pending = 1'b0;
    if (tag.drop_reason == DROP_FLUSHED && pending_order[p.tenant].size() != 0 &&
        pending_order[p.tenant][0] == p.id) begin
      from_pending = 1'b1;
      void'(pending_order[p.tenant].pop_front());
    end else if (slot_order_only) begin
      if (slot_order[p.slot].size() == 0 || slot_order[p.slot][0] != p.id) begin
        fail($sformatf(
             "packet %0d of slot %0d dispatched out of SA order (expected %0d)",
             p.id,
             p.slot,
             slot_order[p.slot].size() ? slot_order[p.slot][0] : -1
             ));
      end else begin
        void'(slot_order[p.slot].pop_front());
      end
    end else if (queue_order[queue].size() == 0 || queue_order[queue][0] != p.id) begin
      fail($sformatf(
           "packet %0d of queue %0d dispatched out of order (expected %0d)",
           p.id,
           queue,
           queue_order[queue].size() ? queue_order[queue][0] : -1
           ));
    end else begin
      void'(queue_order[queue].pop_front());
    end

    // Every packet of a tenant being flushed is dropped, and only those
    if (flush_valid && p.tenant == flush_tenant) begin
      reason = DROP_FLUSHED;
      number = '0;
      flushed[from_pending][p.dir]++;
    end else begin
      reason = expected_reason(p, number);
    end
    if (tag.drop_reason != reason) begin
      fail($sformatf(
           "packet %0d slot %0d: reason %0d, expected %0d", p.id, p.slot, tag.drop_reason, reason));
    end
    reasons_seen[reason]++;
    protect = reason == DROP_NONE && p.action == ACTION_APPLY && !takes_default(p);
    if (protect && tag.seq != number) begin
      fail($sformatf(
           "packet %0d slot %0d: sequence %0d, expected %0d", p.id, p.slot, tag.seq, number));
    end
    fragment_exit = reason != DROP_FLUSHED && takes_default(p);
    if ((tag.host_status == HOST_STATUS_EXC_OUTBOUND) != fragment_exit) begin
      fail($sformatf("packet %0d slot %0d: host status %0d", p.id, p.slot, tag.host_status));
    end
    // A protected outbound packet read its number before its handoff
    if (protect && p.dir == DIR_OUT) begin
      protected_slot[p.slot]++;
      if (out_reads[p.slot] < protected_slot[p.slot]) begin
        fail($sformatf(
             "packet %0d slot %0d: protected with %0d outbound reads for %0d packets",
             p.id,
             p.slot,
             out_reads[p.slot],
             protected_slot[p.slot]
             ));
      end
    end
    if (fragment_exit) fragments_seen[p.tenant_default]++;
    if (protect && p.fragment) fragments_protected++;
    if (fragment_exit && p.route_unread && !p.fragment) routes_defaulted++;
    if (protect && p.route_unread) routes_protected++;
    // A packet flushed from the pending list never passed lookup and holds no pin
    pinned = p.action == ACTION_APPLY && !from_pending;
    if (tag.to_lane != protect || tag.dest != expected_dest(
            p, reason
        ) || tag.chain_is_sa != pinned || tag.tenant != p.tenant || tag.dir != p.dir ||
            int'(tag.length) != p.length) begin
      fail($sformatf("packet %0d: tag fields differ", p.id));
    end
    if (int'(tag.out_length) != expected_out_length(p, reason)) begin
      fail($sformatf(
           "packet %0d slot %0d length %0d: output length %0d, expected %0d",
           p.id,
           p.slot,
           p.length,
           tag.out_length,
           expected_out_length(
               p, reason
           )
           ));
    end else if (protect && p.dir == DIR_OUT) begin
      lengths_checked[(int'(tag.out_length)-p.length)%4]++;
    end
    if (tag.to_lane && lane_blocks[tag.lane] >= LANE_QUEUE_LIMIT_BLOCKS) begin
      fail($sformatf("lane %0d given work at %0d blocks", tag.lane, lane_blocks[tag.lane]));
    end
    tag_packet[tag.free_tag]  = p.page;
    seq_of_tag[tag.free_tag]  = number;
    lane_of_tag[tag.free_tag] = tag.lane;
    next_tag <= next_tag + 1'b1;
    tenant_bytes[p.dir][p.tenant] += p.length;
    dir_bytes[p.dir] += p.length;
    last_served[queue] = cycle;
    handed_slot[p.slot]++;
    if (p.slot == gap_slot) begin
      if (cycle - enqueue_cycle[p.id] > wait_slot_max) wait_slot_max = cycle - enqueue_cycle[p.id];
      if (gap_slot_last != 0 && cycle - gap_slot_last > gap_slot_max) begin
        gap_slot_max = cycle - gap_slot_last;
      end
      gap_slot_last = cycle;
    end
    if (p.tenant == gap_tenant) begin
      if (gap_last != 0 && cycle - gap_last > gap_max) gap_max = cycle - gap_last;
      gap_last = cycle;
    end
    handed++;
    returns_dir.push_back(p.dir);
    returns_length.push_back(p.length);
    returns_due.push_back(cycle + return_delay);
    commits_tenant.push_back(p.tenant);
    commits_due.push_back(cycle + commit_delay + $urandom % 8);
    busy_tags[p.tenant]++;
    page_busy[tag.head] = 1'b0;
    free_pages.push_back(tag.head);
  endtask

  task automatic retried_one();
    packet_t p;
    p = packets[retry.desc.pkt.head];
    if (cap_model) begin
      looked_up_one(p);
      return;
    end
    if (pending_order[p.tenant].size() == 0 || pending_order[p.tenant][0] != p.id) begin
      fail($sformatf("retry of packet %0d out of order", p.id));
    end else begin
      void'(pending_order[p.tenant].pop_front());
    end
    retried++;
    page_busy[retry.desc.pkt.head] = 1'b0;
    free_pages.push_back(retry.desc.pkt.head);
  endtask

  // Commit and egress return the bytes of handed packets. They are reset with the scheduler, so a
  // packet handed before a reset never returns after it.
  always @(posedge clk) begin
    return_valid <= 1'b0;
    for (int d = 0; d < DIRS; d++) begin
      if (egress_bytes_per_cycle != 0 && egress_credit[d] < 20000) begin
        egress_credit[d] <= egress_credit[d] + egress_bytes_per_cycle;
      end
    end
    if (!rst_n) begin
      returns_dir.delete();
      returns_length.delete();
      returns_due.delete();
    end else if (returns_due.size() != 0 && returns_due[0] <= cycle) begin
      if (egress_bytes_per_cycle == 0 || egress_credit[returns_dir[0]] >= returns_length[0]) begin
        return_valid <= 1'b1;
        return_dir <= dir_e'(returns_dir[0]);
        return_length <= pkt_len_t'(returns_length[0]);
        if (egress_bytes_per_cycle != 0) begin
          egress_credit[returns_dir[0]] <= egress_credit[returns_dir[0]] - returns_length[0];
        end
        void'(returns_dir.pop_front());
        void'(returns_length.pop_front());
        void'(returns_due.pop_front());
      end
    end
  end

  // Commit of every tag, in tag order, some cycles after it was taken
  always @(posedge clk) begin
    commit_valid <= 1'b0;
    if (!rst_n) begin
      commits_tenant.delete();
      commits_due.delete();
      for (int t = 0; t < TENANTS; t++) busy_tags[t] = 0;
    end else if (commits_due.size() != 0 && commits_due[0] <= cycle) begin
      commit_valid  <= 1'b1;
      commit_tenant <= tenant_t'(commits_tenant[0]);
      busy_tags[commits_tenant[0]]--;
      void'(commits_tenant.pop_front());
      void'(commits_due.pop_front());
    end
  end

  // Lifetime writes name the tenant and SA index of the packet that made them
  always @(posedge clk) begin
    if (rst_n && life.write_valid) begin
      if (life.write_sa != sa_index_of(
              life.write_slot
          ) || life.write_tenant != slot_tenant[life.write_slot]) begin
        fail($sformatf(
             "lifetime write of slot %0d names tenant %0d SA %0d",
             life.write_slot,
             life.write_tenant,
             life.write_sa
             ));
      end
      life_writes_checked++;
    end
    if (rst_n && flush_unlooked_valid) begin
      unlooked[flush_unlooked_dir]++;
      if (flush_unlooked_tenant != flush_tenant) fail("pending drop reported for another tenant");
    end
  end

  // Count outbound reads at the sequencing port, and flag one naming a slot that must stay unread
  always @(posedge clk) begin
    if (rst_n && seq.req_valid && seq.req_dir == DIR_OUT) begin
      out_reads[seq.req_slot] <= out_reads[seq.req_slot] + 1;
      if (no_read_slot[seq.req_slot]) begin
        stray_reads++;
        if (stray_reads <= 10) begin
          fail($sformatf("outbound sequencing read of slot %0d, whose packets all fail dispatch",
                         seq.req_slot));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Stimulus is driven with blocking writes on the falling edge, and handshakes are sampled on the
  // rising edge. Verilator keeps only the first of two nonblocking writes to one variable in a time
  // step of a suspended process, so back-to-back transfers driven with <= after @(posedge) are lost.
  logic enq_taken;
  logic list_op_taken;
  always @(posedge clk) begin
    enq_taken <= enq.valid && enq.ready;
    list_op_taken <= list_op.valid && list_op.ready;
  end

  task automatic idle_inputs();
    enq.valid = 1'b0;
    list_op.valid = 1'b0;
    list_op.drop = 1'b0;
    list_op.drop_reason = DROP_NONE;
    tenant_cfg.valid = 1'b0;
  endtask

  task automatic set_tenant(int tenant, int weight, int rate, int burst);
    tenant_cfg.valid = 1'b1;
    tenant_cfg.tenant = tenant_t'(tenant);
    tenant_cfg.cfg = '0;
    tenant_cfg.cfg.weight = WEIGHT_W'(weight);
    tenant_cfg.cfg.rate = 16'(rate);
    tenant_cfg.cfg.rate_enable = rate != 0;
    tenant_cfg.cfg.burst = 24'(burst);
    @(negedge clk);
    tenant_cfg.valid = 1'b0;
  endtask

  // Returns false when every page is in use
  function automatic logic new_packet(output packet_t p, input int tenant, input dir_e dir,
                                      input int length, input action_e action, input slot_t slot);
    page_t page;
    if (free_pages.size() == 0) return 1'b0;
    page = free_pages.pop_front();
    p = '{
        id: next_id,
        page: page,
        tenant: tenant_t'(tenant),
        dir: dir,
        length: length,
        action: action,
        drop_reason: action == ACTION_DROP ? DROP_POLICY : DROP_NONE,
        slot: slot,
        seq_low: 32'(next_id),
        l3: L3_IPV6,
        vlans: 0,
        dst_addr: sa_table[slot].tunnel_dst,
        fragment: 1'b0,
        route_unread: 1'b0,
        tenant_default: tenant_defaults[tenant],
        frame_length: length
    };
    next_id++;
    return 1'b1;
  endfunction

  function automatic pkt_desc_t make_desc(packet_t p);
    pkt_desc_t desc;
    desc = '0;
    desc.pkt.head = p.page;
    desc.pkt.tail = p.page;
    desc.pkt.pages = 1;
    desc.pkt.length = pkt_len_t'(p.length);
    desc.pkt.dir = p.dir;
    desc.pkt.tenant = p.tenant;
    desc.pkt.sa_valid = p.action == ACTION_APPLY;
    desc.action = p.action;
    desc.drop_reason = p.drop_reason;
    desc.slot = p.slot;
    desc.seq_low = p.seq_low;
    desc.l3 = p.l3;
    desc.pkt.sa = sa_index_of(p.slot);
    desc.l3_offset = offset_t'(l3_offset_of(p));
    desc.insert_offset = offset_t'(insert_offset_of(p));
    desc.payload_offset = offset_t'(insert_offset_of(p));
    desc.dst_addr = p.dst_addr;
    desc.spi = spi_of(p.slot);
    desc.fragment = p.fragment;
    desc.route_unread = p.route_unread;
    desc.tenant_default = p.tenant_default;
    desc.frame_length = pkt_len_t'(p.frame_length);
    return desc;
  endfunction

  task automatic enqueue(packet_t p, list_kind_e kind, int mshr);
    packets[p.page] = p;
    enqueue_cycle[p.id] = cycle;
    if (p.action == ACTION_APPLY) slot_tenant[p.slot] = p.tenant;
    page_busy[p.page] = 1'b1;
    enq.valid = 1'b1;
    enq.list = kind;
    enq.mshr = mshr_t'(mshr);
    enq.desc = make_desc(p);
    case (kind)
      LIST_MSHR: begin
        mshr_order[mshr].push_back(p.id);
        mshr_slot_model[mshr] = p.slot;
      end
      LIST_PENDING: pending_order[p.tenant].push_back(p.id);
      default: begin
        if (p.action == ACTION_APPLY && p.dir == DIR_OUT && lease_hold[p.slot]) begin
          hold_order[p.slot].push_back(p.id);
        end else begin
          queue_order[{p.tenant, p.dir}].push_back(p.id);
        end
        slot_order[p.slot].push_back(p.id);
      end
    endcase
    enqueued++;
    @(negedge clk);
    while (!enq_taken) @(negedge clk);
    enq.valid = 1'b0;
  endtask

  // A splice marked as a drop turns every packet it moves into a drop under its reason
  int unsigned marked_drops = 0;
  task automatic list_move(list_op_e op, int mshr, int tenant, dir_e dir, logic drop = 1'b0,
                           drop_reason_e reason = DROP_NONE);
    list_op.valid = 1'b1;
    list_op.op = op;
    list_op.mshr = mshr_t'(mshr);
    list_op.tenant = tenant_t'(tenant);
    list_op.dir = dir;
    list_op.drop = drop;
    list_op.drop_reason = reason;
    @(negedge clk);
    while (!list_op_taken) @(negedge clk);
    list_op.valid = 1'b0;
    if (op == LIST_OP_SPLICE_MSHR) begin
      while (mshr_order[mshr].size() != 0) begin
        if (drop) begin
          for (int pg = 0; pg < PAGES; pg++) begin
            if (page_busy[pg] && packets[pg].id == mshr_order[mshr][0]) begin
              packets[pg].action = ACTION_DROP;
              packets[pg].drop_reason = reason;
              marked_drops++;
            end
          end
        end
        if (dir == DIR_OUT && lease_hold[mshr_slot_model[mshr]]) begin
          hold_order[mshr_slot_model[mshr]].push_back(mshr_order[mshr].pop_front());
        end else begin
          queue_order[{tenant_t'(tenant), dir}].push_back(mshr_order[mshr].pop_front());
        end
      end
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Plain outbound SAs, one per tenant and direction, at slot 2 * tenant + direction
  task automatic plain_sas();
    for (int s = 0; s < SLOTS; s++) begin
      sa_table[s] = '{
          valid: 1'b1,
          tenant: tenant_t'(s / 2),
          dir: dir_e'(s % 2),
          mode: MODE_TUNNEL6,
          natt: 1'b0,
          esn: 1'b1,
          deleted: 1'b0,
          tunnel_src: {96'h20010db8_0000_0000_0000_0001, 32'(s)},
          tunnel_dst: {96'h20010db8_0000_0000_0000_0000, 32'(s)},
          bytes_hard: 0,
          packets_hard: 0,
          bytes_soft: 0
      };
      model_seq[s] = 1;
      server_seq[s] = 1;
      server_lease[s] = '1;
      lease_open[s] = 1'b0;
      lease_hold[s] = 1'b0;
      handed_slot[s] = 0;
      model_life[s] = '0;
      server_life[s] = '0;
      replay_slot[s] = 1'b0;
      window_top[s] = '0;
    end
  endtask

  task automatic wait_drained(longint limit);
    longint start;
    start = cycle;
    while (handed + retried < enqueued && cycle - start < limit) @(negedge clk);
    if (handed + retried < enqueued) begin
      fail($sformatf(
           "%0d of %0d packets left after %0d cycles", enqueued - handed - retried, enqueued, limit
           ));
    end
  endtask

  // Keep the tenants of one direction backlogged with arrivals in proportion to their weights
  task automatic backlog_run(int weights[8], dir_e dirs[2], int cycles, int sizes_max);
    real credit[8][2];
    int active_dirs;
    active_dirs = dirs[0] == dirs[1] ? 1 : 2;
    for (int t = 0; t < 8; t++) credit[t] = '{0.0, 0.0};
    for (int c = 0; c < cycles; c++) begin
      packet_t p;
      int chosen_tenant;
      int chosen_dir;
      chosen_tenant = -1;
      for (int k = 0; k < active_dirs; k++) begin
        for (int t = 0; t < 8; t++) begin
          credit[t][k] += 1.5 * 29.4 * weights[t] / MAX_WEIGHT_SUM;
        end
      end
      for (int k = 0; k < active_dirs && chosen_tenant < 0; k++) begin
        int start;
        start = $urandom % 8;
        for (int i = 0; i < 8; i++) begin
          int t;
          t = (start + i) % 8;
          if (credit[t][k] >= 64.0 && queue_order[{tenant_t'(t), dirs[k]}].size() < 120 / active_dirs) begin
            chosen_tenant = t;
            chosen_dir = k;
            break;
          end
        end
      end
      if (chosen_tenant >= 0 && new_packet(
              p, chosen_tenant, dirs[chosen_dir], 64 + $urandom % (sizes_max - 63), ACTION_BYPASS, 0
          )) begin
        credit[chosen_tenant][chosen_dir] -= p.length;
        enqueue(p, LIST_QUEUE, 0);
      end else begin
        @(negedge clk);
      end
      if (cycle % TICK == 0 && ticks < MAX_TICKS) begin
        tick_bytes[ticks] = tenant_bytes;
        ticks++;
      end
    end
  endtask

  // Each tenant's bytes over every window stay within one quantum plus 9,216 of its share
  task automatic check_fairness(int weights[8], int first_tick, dir_e dir);
    int worst;
    int weight_sum;
    weight_sum = 0;
    for (int t = 0; t < 8; t++) weight_sum += weights[t];
    worst = 0;
    for (int start = first_tick; start + WINDOW / TICK < ticks; start++) begin
      longint total;
      int stop;
      stop  = start + WINDOW / TICK;
      total = 0;
      for (int t = 0; t < 8; t++) total += tick_bytes[stop][dir][t] - tick_bytes[start][dir][t];
      for (int t = 0; t < 8; t++) begin
        longint got;
        real share;
        real bound;
        got   = tick_bytes[stop][dir][t] - tick_bytes[start][dir][t];
        share = real'(total) * weights[t] / weight_sum;
        bound = real'(weights[t]) * drr_quantum + 9216.0;
        if ((got > share ? got - share : share - got) > bound) begin
          fail($sformatf(
               "tenant %0d took %0d bytes in window %0d, share %0.0f, bound %0.0f",
               t,
               got,
               start,
               share,
               bound
               ));
        end
        if (int'(got > share ? got - share : share - got) > worst) begin
          worst = int'(got > share ? got - share : share - got);
        end
      end
    end
    $display("fairness of direction %0d: %0d windows checked", dir,
             ticks - first_tick - WINDOW / TICK);
    $display("largest deviation %0d bytes", worst);
    if (ticks - first_tick <= WINDOW / TICK) fail("no whole window was measured");
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests

  task automatic test_drr_weights_eight();
    int weights[8] = '{1, 1, 2, 2, 4, 4, 8, 8};
    dir_e dirs[2] = '{DIR_OUT, DIR_OUT};
    egress_bytes_per_cycle = 29;
    inflight_out = 24'd16384;
    for (int t = 0; t < 8; t++) set_tenant(t, weights[t], 0, 0);
    backlog_run(weights, dirs, 5 * WINDOW / 2, 1500);
    check_fairness(weights, 8, DIR_OUT);
  endtask

  task automatic test_drr_two_way_congested();
    int weights[8] = '{1, 2, 4, 8, 1, 2, 4, 8};
    dir_e dirs[2] = '{DIR_OUT, DIR_IN};
    egress_bytes_per_cycle = 29;
    inflight_out = 24'd16384;
    inflight_in = 24'd16384;
    for (int t = 0; t < 8; t++) set_tenant(t, weights[t], 0, 0);
    backlog_run(weights, dirs, 5 * WINDOW / 2, 1500);
    check_fairness(weights, 8, DIR_OUT);
    check_fairness(weights, 8, DIR_IN);
    if (dir_bytes[DIR_IN] < dir_bytes[DIR_OUT] * 9 / 10 ||
        dir_bytes[DIR_OUT] < dir_bytes[DIR_IN] * 9 / 10) begin
      fail($sformatf("directions got %0d and %0d bytes", dir_bytes[DIR_OUT], dir_bytes[DIR_IN]));
    end
  endtask

  // Every backlogged queue is served within the bound that the checker asserts too
  task automatic test_drr_progress_bound();
    int weights[8] = '{8, 1, 8, 1, 8, 1, 8, 1};
    dir_e dirs[2] = '{DIR_OUT, DIR_IN};
    longint longest;
    egress_bytes_per_cycle = 0;
    for (int t = 0; t < 8; t++) set_tenant(t, weights[t], 0, 0);
    for (int q = 0; q < QUEUES; q++) last_served[q] = cycle;
    longest = 0;
    fork
      backlog_run(weights, dirs, 40000, 9216);
      begin
        repeat (39000) begin
          @(negedge clk);
          for (int t = 0; t < 8; t++) begin
            for (int d = 0; d < 2; d++) begin
              if (queue_order[{tenant_t'(t), dir_e'(d)}].size() != 0 &&
                  cycle - last_served[{tenant_t'(t), dir_e'(d)}] > longest) begin
                longest = cycle - last_served[{tenant_t'(t), dir_e'(d)}];
              end
            end
          end
        end
      end
    join
    $display("longest wait of a backlogged queue: %0d cycles", longest);
    if (longest > PROGRESS_BOUND) begin
      fail($sformatf("a queue waited %0d cycles", longest));
    end
  endtask

  task automatic test_token_bucket_rate();
    // Tenant 0 at 1,882/256 bytes per cycle, tenant 1 unlimited, both backlogged
    longint start_bytes[2];
    longint start_cycle;
    real measured;
    set_tenant(0, 1, 1882, 4096);
    set_tenant(1, 1, 0, 0);
    fork
      begin
        for (int c = 0; c < 60000; c++) begin
          packet_t p;
          int t;
          t = c % 2;
          if (queue_order[{tenant_t'(t), DIR_OUT}].size() < 60 && new_packet(
                  p, t, DIR_OUT, 64 + $urandom % 1400, ACTION_BYPASS, 0
              )) begin
            enqueue(p, LIST_QUEUE, 0);
          end else begin
            @(negedge clk);
          end
        end
      end
      begin
        repeat (10000) @(negedge clk);
        start_bytes = '{tenant_bytes[DIR_OUT][0], tenant_bytes[DIR_OUT][1]};
        start_cycle = cycle;
        repeat (40000) @(negedge clk);
        measured = real'(tenant_bytes[DIR_OUT][0] - start_bytes[0]) / real'(cycle - start_cycle);
        $display("rate-limited tenant: %0.3f bytes per cycle, set %0.3f", measured, 1882.0 / 256);
        if (measured > 1882.0 / 256 * 1.02 + 4096.0 / 40000 || measured < 1882.0 / 256 * 0.95) begin
          fail($sformatf("rate %0.3f bytes per cycle", measured));
        end
        if (tenant_bytes[DIR_OUT][1] - start_bytes[1] < 10 * (tenant_bytes[DIR_OUT][0] - start_bytes[0])) begin
          fail("unlimited tenant was held back");
        end
      end
    join
  endtask

  task automatic test_inflight_limit();
    // Commit never returns bytes: dispatch stops once the limit is passed
    longint held_bytes;
    inflight_out = 24'd8000;
    return_delay = 1_000_000;
    set_tenant(0, 1, 0, 0);
    for (int k = 0; k < 40; k++) begin
      packet_t p;
      void'(new_packet(p, 0, DIR_OUT, 1000, ACTION_BYPASS, 0));
      enqueue(p, LIST_QUEUE, 0);
    end
    repeat (200) @(negedge clk);
    $display("in-flight limit 8000: %0d bytes dispatched", dir_bytes[DIR_OUT]);
    if (dir_bytes[DIR_OUT] < 8001 || dir_bytes[DIR_OUT] > 8000 + 1000 + 4 * 1000) begin
      fail($sformatf("%0d bytes dispatched against a limit of 8000", dir_bytes[DIR_OUT]));
    end
    held_bytes = dir_bytes[DIR_OUT];
    repeat (200) @(negedge clk);
    if (dir_bytes[DIR_OUT] != held_bytes) fail("dispatch went on past the limit");
    // Inbound is not held by the outbound limit
    for (int k = 0; k < 10; k++) begin
      packet_t p;
      void'(new_packet(p, 1, DIR_IN, 500, ACTION_BYPASS, 0));
      enqueue(p, LIST_QUEUE, 0);
    end
    repeat (200) @(negedge clk);
    if (dir_bytes[DIR_IN] != 5000) fail("inbound held by the outbound limit");
    // Returned bytes open the direction again
    return_delay = 0;
    for (int k = 0; k < returns_due.size(); k++) returns_due[k] = cycle;
    wait_drained(20000);
  endtask

  task automatic test_mshr_splice_order();
    // Misses park on MSHR lists while their queue is busy, then splice behind it. MSHR m holds
    // packets of tenant m % 4 in direction m / 4 % 2 only, as one SA would.
    for (int t = 0; t < 4; t++) set_tenant(t, 1 + t, 0, 0);
    for (int round = 0; round < 80; round++) begin
      int   mshr;
      int   t;
      dir_e dir;
      mshr = $urandom % MSHRS;
      t = mshr % 4;
      dir = dir_e'(mshr / 4 % 2);
      for (int k = 0; k < 1 + $urandom % 6; k++) begin
        packet_t p;
        if (new_packet(p, t, dir, 64 + $urandom % 2000, ACTION_BYPASS, 0)) begin
          enqueue(p, ($urandom % 2) ? LIST_MSHR : LIST_QUEUE, mshr);
        end
      end
      if ($urandom % 3 == 0) begin
        list_move(LIST_OP_SPLICE_MSHR, mshr, t, dir);
      end
      repeat ($urandom % 20) @(negedge clk);
    end
    for (int m = 0; m < MSHRS; m++) begin
      list_move(LIST_OP_SPLICE_MSHR, m, m % 4, dir_e'(m / 4 % 2));
    end
    wait_drained(50000);
  endtask

  // Parked packets of valid SAs move from MSHR lists into busy queues, and some splices carry
  // the drop of an unusable fill, so those packets leave as drops without a pin
  task automatic test_mshr_splice_drop();
    for (int t = 0; t < 4; t++) set_tenant(t, 1 + t, 0, 0);
    for (int round = 0; round < 120; round++) begin
      int   mshr;
      int   t;
      dir_e dir;
      mshr = $urandom % MSHRS;
      t = mshr % 4;
      dir = DIR_OUT;
      for (int k = 0; k < 1 + $urandom % 6; k++) begin
        packet_t p;
        if (new_packet(p, t, dir, 64 + $urandom % 1500, ACTION_APPLY, slot_t'(2 * t))) begin
          enqueue(p, ($urandom % 3) ? LIST_MSHR : LIST_QUEUE, mshr);
        end
      end
      if ($urandom % 3 == 0 && mshr_order[mshr].size() != 0) begin
        case ($urandom % 3)
          0: list_move(LIST_OP_SPLICE_MSHR, mshr, t, dir, 1'b1, DROP_SA_INVALID);
          1: list_move(LIST_OP_SPLICE_MSHR, mshr, t, dir, 1'b1, DROP_OWNERSHIP);
          default: list_move(LIST_OP_SPLICE_MSHR, mshr, t, dir);
        endcase
      end
      repeat ($urandom % 20) @(negedge clk);
    end
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_order[m].size() != 0) begin
        list_move(LIST_OP_SPLICE_MSHR, m, m % 4, DIR_OUT, m % 2 == 0, DROP_OWNERSHIP);
      end
    end
    wait_drained(100000);
    $display("%0d parked packets left as drops", marked_drops);
    if (marked_drops == 0) fail("no parked packet was marked as a drop");
  endtask

  // Retry every pending list of the first four tenants until it is empty
  task automatic retry_pending_lists();
    for (int t = 0; t < 4; t++) begin
      while (pending_order[t].size() != 0) begin
        list_move(LIST_OP_PENDING_RETRY, 0, t, DIR_OUT);
        repeat (20) @(negedge clk);
      end
    end
  endtask

  task automatic test_pending_retry_order();
    for (int t = 0; t < 4; t++) set_tenant(t, 1, 0, 0);
    for (int round = 0; round < 80; round++) begin
      int t;
      t = $urandom % 4;
      for (int k = 0; k < 1 + $urandom % 5; k++) begin
        packet_t p;
        if (new_packet(p, t, dir_e'($urandom % 2), 64 + $urandom % 1500, ACTION_BYPASS, 0)) begin
          enqueue(p, ($urandom % 3) ? LIST_PENDING : LIST_QUEUE, 0);
        end
      end
      if ($urandom % 2 == 0) begin
        list_move(LIST_OP_PENDING_RETRY, 0, $urandom % 4, DIR_OUT);
      end
      repeat ($urandom % 10) @(negedge clk);
    end
    retry_pending_lists();
    wait_drained(50000);
    $display("%0d packets retried, %0d dispatched", retried, handed);
  endtask

  // Cache model behind the retry port, with per-tenant MSHR caps and re-parking at the tail
  localparam int unsigned LOOKUP_DELAY = 8;
  localparam int unsigned MODEL_SAS = 6;

  int unsigned model_sa[int unsigned];
  int unsigned sa_input_order[MODEL_SAS][$];
  int unsigned sa_checked = 0;
  int unsigned reparked = 0;
  packet_t lookup_packets[$];
  longint lookup_due[$];
  int model_cap[TENANTS];
  int model_used[TENANTS];
  int model_pending[TENANTS];
  logic model_retry_busy[TENANTS];
  logic sa_cached[MODEL_SAS];
  int sa_mshr[MODEL_SAS];
  longint mshr_fill_due[MSHRS];
  int mshr_sa[MSHRS];

  function automatic void sa_order_check(packet_t p);
    int unsigned sa;
    sa = model_sa[p.id];
    if (sa_input_order[sa].size() == 0 || sa_input_order[sa][0] != p.id) begin
      fail($sformatf(
           "packet %0d of SA %0d dispatched out of SA order (expected %0d)",
           p.id,
           sa,
           sa_input_order[sa].size() ? sa_input_order[sa][0] : -1
           ));
      for (int k = 0; k < sa_input_order[sa].size(); k++) begin
        if (sa_input_order[sa][k] == p.id) begin
          sa_input_order[sa].delete(k);
          break;
        end
      end
    end else begin
      void'(sa_input_order[sa].pop_front());
      sa_checked++;
    end
  endfunction

  // Start the lookup of a retried packet, which the model decides a few cycles later
  function automatic void looked_up_one(packet_t p);
    for (int k = 0; k < pending_order[p.tenant].size(); k++) begin
      if (pending_order[p.tenant][k] == p.id) begin
        pending_order[p.tenant].delete(k);
        break;
      end
    end
    retried++;
    lookup_packets.push_back(p);
    lookup_due.push_back(cycle + LOOKUP_DELAY);
  endfunction

  function automatic int free_mshr();
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_sa[m] < 0) return m;
    end
    return -1;
  endfunction

  // Decide a lookup as the cache does: hit, merge, miss under the cap, or park
  task automatic model_decide(packet_t p, logic from_retry);
    int unsigned sa;
    int m;
    sa = model_sa[p.id];
    if (from_retry) begin
      model_pending[p.tenant]--;
      model_retry_busy[p.tenant] = 1'b0;
    end
    if (!from_retry && model_pending[p.tenant] != 0) begin
      model_pending[p.tenant]++;
      enqueue(p, LIST_PENDING, 0);
    end else if (sa_cached[sa]) begin
      enqueue(p, LIST_QUEUE, 0);
    end else if (sa_mshr[sa] >= 0) begin
      enqueue(p, LIST_MSHR, sa_mshr[sa]);
    end else if (model_used[p.tenant] < model_cap[p.tenant] && free_mshr() >= 0) begin
      m = free_mshr();
      model_used[p.tenant]++;
      sa_mshr[sa] = m;
      mshr_sa[m] = sa;
      mshr_fill_due[m] = cycle + 20 + $urandom % 60;
      enqueue(p, LIST_MSHR, m);
    end else begin
      if (from_retry) reparked++;
      model_pending[p.tenant]++;
      enqueue(p, LIST_PENDING, 0);
    end
  endtask

  // Run one cycle of the model: decisions that are due, fills, then retries
  task automatic model_step();
    int unsigned sa;
    while (lookup_packets.size() != 0 && lookup_due[0] <= cycle) begin
      packet_t p;
      p = lookup_packets.pop_front();
      void'(lookup_due.pop_front());
      model_decide(p, 1'b1);
    end
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_sa[m] >= 0 && mshr_fill_due[m] <= cycle) begin
        sa = mshr_sa[m];
        list_move(LIST_OP_SPLICE_MSHR, m, sa % 2, DIR_OUT);
        sa_cached[sa] = 1'b1;
        sa_mshr[sa] = -1;
        mshr_sa[m] = -1;
        model_used[sa%2]--;
      end
    end
    for (int t = 0; t < 2; t++) begin
      if (model_pending[t] != 0 && !model_retry_busy[t] && model_used[t] < model_cap[t]) begin
        model_retry_busy[t] = 1'b1;
        list_move(LIST_OP_PENDING_RETRY, 0, t, DIR_OUT);
      end
    end
    @(negedge clk);
  endtask

  // Admit a new packet of model SA sa, owned by tenant sa % 2
  task automatic model_admit(int unsigned sa, output packet_t p);
    while (!new_packet(p, sa % 2, DIR_OUT, 64 + $urandom % 1500, ACTION_BYPASS, 0)) model_step();
    model_sa[p.id] = sa;
    sa_input_order[sa].push_back(p.id);
    model_decide(p, 1'b0);
  endtask

  function automatic logic model_idle();
    logic idle;
    idle = lookup_packets.size() == 0;
    for (int t = 0; t < 2; t++) if (model_pending[t] != 0) idle = 1'b0;
    for (int m = 0; m < MSHRS; m++) if (mshr_sa[m] >= 0) idle = 1'b0;
    return idle;
  endfunction

  task automatic test_pending_retry_cap();
    packet_t p;
    longint start;
    int unsigned first_id;
    cap_model = 1'b1;
    for (int t = 0; t < 4; t++) set_tenant(t, 1, 0, 0);
    for (int t = 0; t < TENANTS; t++) begin
      model_cap[t] = 1;
      model_used[t] = 0;
      model_pending[t] = 0;
      model_retry_busy[t] = 1'b0;
    end
    for (int s = 0; s < MODEL_SAS; s++) begin
      sa_cached[s] = 1'b0;
      sa_mshr[s]   = -1;
    end
    for (int m = 0; m < MSHRS; m++) mshr_sa[m] = -1;

    // Tenant 0 at its cap of one, with packets of SAs 2 and 4 waiting on its pending list
    model_admit(0, p);
    model_admit(2, p);
    model_admit(4, p);

    // Admit a packet of SA 4 once the retry has started, ahead of the decision on the older one
    while (lookup_packets.size() == 0) model_step();
    first_id = lookup_packets[0].id;
    if (sa_input_order[4].size() == 0) fail("no packet of SA 4 waits ahead of the new one");
    model_admit(4, p);
    $display("cycle %0d: packet %0d of SA 4 admitted behind retried packet %0d", cycle, p.id,
             first_id);

    // Drain the case, then run a random mix on two tenants with caps of one and two
    start = cycle;
    while (!model_idle() && cycle - start < 20000) model_step();
    $display("cycle %0d: case done, %0d parked again", cycle, reparked);
    model_cap[1] = 2;
    for (int k = 0; k < 400; k++) begin
      if ($urandom % 3 == 0) begin
        model_admit($urandom % MODEL_SAS, p);
      end else begin
        model_step();
      end
      if ($urandom % 50 == 0) begin
        // Age one SA out, so it misses again
        sa_cached[$urandom%MODEL_SAS] = 1'b0;
      end
    end
    start = cycle;
    while (!model_idle() && cycle - start < 50000) model_step();
    if (!model_idle()) fail("the cache model did not drain");
    wait_drained(50000);
    for (int s = 0; s < MODEL_SAS; s++) begin
      if (sa_input_order[s].size() != 0) fail($sformatf("SA %0d has packets left", s));
    end
    $display("%0d packets checked in SA order, %0d parked again", sa_checked, reparked);
    if (sa_checked == 0) fail("no packet was checked in SA order");
  endtask

  // One tenant's packets meet every dispatch check, some back to back on one SA
  task automatic test_dispatch_drops();
    set_tenant(1, 1, 0, 0);
    set_tenant(2, 1, 0, 0);
    sa_table[10].tenant = 7;  // ownership
    sa_table[11].tunnel_dst = '1;  // destination
    sa_table[12].deleted = 1'b1;  // deleted
    sa_table[13].dir = DIR_IN;  // direction
    server_life[14].hard_expired = 1'b1;  // expired
    model_life[14].hard_expired = 1'b1;
    replay_slot[15] = 1'b1;  // replay
    sa_table[16].esn = 1'b0;  // overflow after two
    server_seq[16] = 64'hffff_fffe;
    model_seq[16] = 64'hffff_fffe;
    sa_table[17].bytes_hard = 20000;  // byte limit
    sa_table[17].bytes_soft = 8000;
    sa_table[18].packets_hard = 7;  // packet limit
    sa_table[19].mode = MODE_TUNNEL4;  // inbound IPv4 with ESN inference
    sa_table[19].tunnel_dst = {32'hc0a80a01, 96'h0};
    window_top[19] = 64'h1_0000_0100;
    for (int s = 10; s <= 20; s++) begin
      sa_table[s].valid = 1'b1;
      if (s != 10) sa_table[s].tenant = 1;
      sa_table[s].dir = s == 13 ? DIR_IN : (s == 11 || s == 15 || s == 19 ? DIR_IN : DIR_OUT);
    end
    for (int k = 0; k < 400; k++) begin
      packet_t p;
      slot_t slot;
      int tenant;
      dir_e dir;
      action_e action;
      slot = slot_t'(10 + $urandom % 10);
      dir = slot == 11 || slot == 15 || slot == 19 ? DIR_IN : DIR_OUT;
      tenant = 1;
      action = ($urandom % 8 == 0) ? ACTION_DROP : ACTION_APPLY;
      if ($urandom % 6 == 0) begin
        slot = 20;
        dir  = DIR_OUT;
      end
      if (slot == 11 && $urandom % 2) begin
        tenant = 1;
      end
      sa_table[20].tenant = 1;
      sa_table[20].dir = DIR_OUT;
      while (!new_packet(p, tenant, dir, 64 + $urandom % 3000, action, slot)) @(negedge clk);
      if (slot == 11 && $urandom % 2) p.dst_addr = sa_table[11].tunnel_dst;
      // An IPv4 address in the low word must not match
      if (slot == 19) begin
        p.l3 = L3_IPV4;
        if ($urandom % 4 == 0) p.dst_addr = {96'h0, 32'hc0a80a01};
      end
      enqueue(p, LIST_QUEUE, 0);
      if ($urandom % 4 == 0) repeat ($urandom % 8) @(negedge clk);
    end
    wait_drained(50000);
    for (int s = 10; s <= 20; s++) begin
      if (server_seq[s] != model_seq[s] || server_life[s] != model_life[s]) begin
        fail($sformatf(
             "slot %0d holds sequence %0d and %0d bytes, expected %0d and %0d",
             s,
             server_seq[s],
             server_life[s].bytes,
             model_seq[s],
             model_life[s].bytes
             ));
      end
    end
    if (!server_life[17].soft_raised) fail("soft limit of slot 17 not raised");
  endtask

  // Outbound tunnel IPv4, tunnel IPv6, transport and UDP-encapsulated jobs carry their templates
  task automatic test_dispatch_templates();
    mode_e modes[4] = '{MODE_TUNNEL4, MODE_TUNNEL6, MODE_TRANSPORT, MODE_TUNNEL4};
    set_tenant(5, 1, 0, 0);
    for (int k = 0; k < 4; k++) begin
      sa_table[40+k].tenant = 5;
      sa_table[40+k].dir = DIR_OUT;
      sa_table[40+k].mode = modes[k];
      sa_table[40+k].natt = k == 3;
      if (modes[k] == MODE_TUNNEL4) begin
        sa_table[40+k].tunnel_src = {32'hc6336401, 96'h0};
        sa_table[40+k].tunnel_dst = {32'hcb007102 + 32'(k), 96'h0};
      end
    end
    for (int k = 0; k < 80; k++) begin
      packet_t p;
      int unsigned which;
      which = k % 4;
      while (!new_packet(
          p, 5, DIR_OUT, 90 + $urandom % 1400, ACTION_APPLY, slot_t'(40 + which)
      )) begin
        @(negedge clk);
      end
      p.l3 = which == 1 ? L3_IPV6 : L3_IPV4;
      enqueue(p, LIST_QUEUE, 0);
    end
    wait_drained(20000);
    repeat (50) @(negedge clk);
    $display("templates checked: %0d tunnel IPv4, %0d tunnel IPv6, %0d transport, %0d UDP",
             templates_checked[0], templates_checked[1], templates_checked[2],
             templates_checked[3]);
    for (int k = 0; k < 4; k++) begin
      if (templates_checked[k] < 20)
        fail($sformatf("only %0d templates of kind %0d", templates_checked[k], k));
    end
  endtask

  // Dispatch waits at the end of a lease and keeps the sequence gapless
  task automatic test_lease_wait();
    parks_allowed = 1'b1;
    set_tenant(3, 1, 0, 0);
    sa_table[6].tenant = 3;
    sa_table[6].dir = DIR_OUT;
    server_lease[6] = 5;
    for (int k = 0; k < 12; k++) begin
      packet_t p;
      void'(new_packet(p, 3, DIR_OUT, 200, ACTION_APPLY, 6));
      enqueue(p, LIST_QUEUE, 0);
    end
    repeat (300) @(negedge clk);
    if (handed != 4) fail($sformatf("%0d packets passed a lease of 4 numbers", handed));
    server_lease[6] = 100;
    wait_drained(5000);
  endtask

  // A fill whose lease write is answered after 2,000 cycles holds only its own packets, while
  // another SA of its tenant and another tenant go on
  task automatic test_lease_fill_hold();
    longint  answered;
    packet_t p;
    lease_model   = 1'b1;
    lease_latency = 2000;
    set_tenant(3, 1, 0, 0);
    set_tenant(5, 1, 0, 0);
    sa_table[200].tenant = 3;
    sa_table[200].dir = DIR_OUT;

    // Misses of slot 6 park on MSHR 2, then the fill splices them while its lease is open
    for (int k = 0; k < 4; k++) begin
      void'(new_packet(p, 3, DIR_OUT, 300, ACTION_APPLY, 6));
      enqueue(p, LIST_MSHR, 2);
    end
    fill_lease(6, 3);
    answered = cycle + longint'(lease_latency);
    list_move(LIST_OP_SPLICE_MSHR, 2, 3, DIR_OUT);
    $display("[%0d] fill of slot 6 spliced, lease answered at %0d", cycle, answered);

    // Hits of the filled SA join its hold, the other SAs flow
    for (int k = 0; k < 3; k++) begin
      void'(new_packet(p, 3, DIR_OUT, 300, ACTION_APPLY, 6));
      enqueue(p, LIST_QUEUE, 0);
    end
    gap_tenant = 5;
    for (int k = 0; k < 150; k++) begin
      void'(new_packet(p, 5, DIR_OUT, 200, ACTION_APPLY, 10));
      enqueue(p, LIST_QUEUE, 0);
      if (k % 10 == 0) begin
        void'(new_packet(p, 3, DIR_OUT, 200, ACTION_APPLY, 200));
        enqueue(p, LIST_QUEUE, 0);
      end
      repeat (4) @(negedge clk);
    end

    // Just before the answer only the held SA waits
    while (cycle < answered - 50) @(negedge clk);
    $display("[%0d] before the answer: slot 6 %0d, slot 10 %0d, slot 200 %0d packets dispatched",
             cycle, handed_slot[6], handed_slot[10], handed_slot[200]);
    if (handed_slot[6] != 0)
      fail($sformatf("%0d packets of slot 6 left before its lease", handed_slot[6]));
    if (handed_slot[10] != 150 || handed_slot[200] != 15) begin
      fail("packets of other SAs waited for the lease of slot 6");
    end
    wait_drained(5000);
    if (handed_slot[6] != 7) fail($sformatf("%0d of 7 packets of slot 6 left", handed_slot[6]));
    $display("longest gap between dispatches of tenant 5: %0d cycles", gap_max);
    if (gap_max > 100) fail("dispatch stopped for tenant 5");
  endtask

  // A command's MSHR splices no packets while a fill of the slot its list last held waits for its
  // lease. The held packets still join their own tenant's queue, not the command's tenant's, whose
  // token bucket never lets a packet out.
  task automatic test_lease_hold_empty_splice();
    packet_t p;
    lease_model   = 1'b1;
    lease_latency = 400;
    set_tenant(3, 1, 0, 0);
    set_tenant(4, 1, 0, 0);
    set_tenant(9, 1, 1, 0);

    // MSHR 5 last held a packet of slot 6
    void'(new_packet(p, 4, DIR_OUT, 200, ACTION_BYPASS, 6));
    enqueue(p, LIST_MSHR, 5);
    list_move(LIST_OP_SPLICE_MSHR, 5, 4, DIR_OUT);
    wait_drained(2000);

    // Slot 6 is filled again for tenant 3 and held, then the empty MSHR 5 splices for tenant 9
    for (int k = 0; k < 3; k++) begin
      void'(new_packet(p, 3, DIR_OUT, 300, ACTION_APPLY, 6));
      enqueue(p, LIST_MSHR, 2);
    end
    fill_lease(6, 3);
    list_move(LIST_OP_SPLICE_MSHR, 2, 3, DIR_OUT);
    list_move(LIST_OP_SPLICE_MSHR, 5, 9, DIR_OUT);
    wait_drained(3000);
    if (handed_slot[6] != 4) fail($sformatf("%0d of 4 packets of slot 6 left", handed_slot[6]));
  endtask

  // Lease ends under full rate with a lease of 64 numbers and 2,000 cycles per lease write: the
  // SA waits for each renewal while another tenant keeps its pace
  task automatic test_lease_end_full_rate();
    packet_t p;
    longint  start;
    parks_allowed = 1'b1;
    lease_model   = 1'b1;
    lease_length  = 64;
    lease_latency = 2000;
    set_tenant(3, 1, 0, 0);
    set_tenant(5, 1, 0, 0);
    server_lease[6] = server_seq[6] + seq_t'(lease_length);

    // Slot 6 backlogged at once, tenant 5 one packet every 20 cycles
    start = cycle;
    for (int k = 0; k < 400; k++) begin
      void'(new_packet(p, 3, DIR_OUT, 128, ACTION_APPLY, 6));
      enqueue(p, LIST_QUEUE, 0);
    end
    gap_tenant = 5;
    for (int k = 0; k < 300; k++) begin
      void'(new_packet(p, 5, DIR_OUT, 128, ACTION_APPLY, 10));
      enqueue(p, LIST_QUEUE, 0);
      repeat (19) @(negedge clk);
    end
    wait_drained(40000);
    $display("slot 6: %0d packets in %0d cycles over %0d renewals", handed_slot[6], cycle - start,
             lease_renewals);
    $display("longest gap between dispatches of tenant 5: %0d cycles", gap_max);
    if (handed_slot[6] != 400 || handed_slot[10] != 300) fail("not every packet was dispatched");
    if (lease_renewals < 6) fail($sformatf("only %0d renewals", lease_renewals));
    if (gap_max > 100) fail("dispatch stopped for tenant 5 at a lease end of slot 6");
  endtask

  // Two SAs of one tenant meet their lease ends, slot 6 with a renewal answered after 3,000 cycles
  // and slot 200 with one answered after 100. Slot 6 parks and waits, slot 200 keeps its pace.
  // Both SAs share the tenant's queue, so the gap bound allows one pass of slot 6's backlog.
  task automatic test_lease_end_two_sas();
    packet_t p;
    longint  answered;
    parks_allowed = 1'b1;
    slot_order_only = 1'b1;
    lease_model = 1'b1;
    lease_length = 64;
    lease_latency_slot[6] = 3000;
    lease_latency_slot[200] = 100;
    set_tenant(3, 1, 0, 0);
    sa_table[200].tenant = 3;
    sa_table[200].dir = DIR_OUT;
    server_lease[6] = server_seq[6] + 20;
    server_lease[200] = server_seq[200] + 20;

    // Slot 6 backlogged at once, slot 200 one packet every 20 cycles
    for (int k = 0; k < 100; k++) begin
      void'(new_packet(p, 3, DIR_OUT, 128, ACTION_APPLY, 6));
      enqueue(p, LIST_QUEUE, 0);
    end
    answered = cycle + 3000;
    gap_slot = 200;
    for (int k = 0; k < 300; k++) begin
      void'(new_packet(p, 3, DIR_OUT, 128, ACTION_APPLY, 200));
      enqueue(p, LIST_QUEUE, 0);
      repeat (19) @(negedge clk);
      if (cycle > answered - 200 && cycle < answered - 150 && handed_slot[6] != 20) begin
        fail($sformatf("%0d packets of slot 6 left on a lease of 20 numbers", handed_slot[6]));
      end
    end
    wait_drained(20000);
    $display("slot 6: %0d packets over %0d renewals, slot 200: %0d packets", handed_slot[6],
             lease_renewals, handed_slot[200]);
    $display("slot 200: longest wait from enqueue to dispatch %0d cycles, longest gap %0d cycles",
             wait_slot_max, gap_slot_max);
    if (handed_slot[6] != 100 || handed_slot[200] != 300) fail("not every packet was dispatched");
    // Slot 200 may wait once behind the queued packets of slot 6 as they pass the decision stage
    // to be parked, one a cycle, but never for the renewal of slot 6
    if (wait_slot_max > 250 || gap_slot_max > 250) fail("slot 200 waited for the lease of slot 6");
  endtask

  // Many SAs of three tenants on a lease of 16 numbers, with renewals answered after 40 to 2,500
  // cycles. With +sas=64 +slow more SAs than there are lease-end holds reach their lease ends at
  // once, and the decision stage waits for a hold. Every SA
  // keeps its order and its numbers, and no number at or past an acknowledged end is issued.
  task automatic test_lease_end_random();
    packet_t p;
    int unsigned latencies[4] = '{40, 800, 2500, 2500};
    longint waits = 0;
    int sa_count = 32;
    void'($value$plusargs("sas=%d", sa_count));
    if ($test$plusargs("slow")) latencies = '{2500, 2500, 2500, 2500};
    parks_allowed = 1'b1;
    slot_order_only = 1'b1;
    lease_model = 1'b1;
    lease_length = 16;
    for (int t = 2; t < 5; t++) set_tenant(t, 1, 0, 0);
    for (int k = 0; k < sa_count; k++) begin
      slot_t slot;
      slot = slot_t'(300 + k);
      sa_table[slot].tenant = tenant_t'(2 + k % 3);
      sa_table[slot].dir = DIR_OUT;
      lease_latency_slot[slot] = latencies[k%4];
      server_lease[slot] = server_seq[slot] + seq_t'(4 + k % 13);
    end
    fork
      begin
        for (int n = 0; n < 3000; n++) begin
          slot_t slot;
          slot = slot_t'(300 + $urandom % sa_count);

          // Keep pages spare, so a page freed at its tag is not reused before its lane job leaves
          while (free_pages.size() < 64) @(negedge clk);
          while (!new_packet(
              p, 2 + (slot - 300) % 3, DIR_OUT, 64 + $urandom % 540, ACTION_APPLY, slot
          )) begin
            @(negedge clk);
          end
          enqueue(p, LIST_QUEUE, 0);
          repeat ($urandom % 4) @(negedge clk);
          if (n % 500 == 0) $display("[%0d] %0d packets enqueued", cycle, n);
        end
      end
      begin
        while (handed < 3000) begin
          @(negedge clk);
          if (dut.u_dispatch.u_decide.lease_wait) waits++;
        end
      end
    join
    wait_drained(80000);
    $display(
        "%0d renewals, %0d descriptor reads for %0d packets, %0d cycles at a lease end with every hold taken",
        lease_renewals, desc_reads, enqueued, waits);
    for (int k = 0; k < sa_count; k++) begin
      if (slot_order[300+k].size() != 0) fail($sformatf("slot %0d kept packets", 300 + k));
    end
  endtask

  // Output lengths of outbound jobs over every mode, UDP encapsulation, VLAN tags and padding
  task automatic test_dispatch_out_length();
    mode_e modes[4] = '{MODE_TUNNEL4, MODE_TUNNEL6, MODE_TRANSPORT, MODE_TRANSPORT};
    set_tenant(6, 1, 0, 0);
    for (int k = 0; k < 8; k++) begin
      sa_table[70+k].tenant = 6;
      sa_table[70+k].dir = DIR_OUT;
      sa_table[70+k].mode = modes[k%4];
      sa_table[70+k].natt = k >= 4;
    end
    for (int k = 0; k < 240; k++) begin
      packet_t p;
      slot_t   slot;
      slot = slot_t'(70 + $urandom % 8);
      while (!new_packet(
          p, 6, DIR_OUT, 100 + $urandom % 2000, ACTION_APPLY, slot
      )) begin
        @(negedge clk);
      end
      p.vlans = $urandom % 3;
      p.l3 = ($urandom % 2) ? L3_IPV6 : L3_IPV4;
      if (k % 10 == 0) p.length = 9216;
      enqueue(p, LIST_QUEUE, 0);
    end
    wait_drained(40000);
    $display("output lengths checked by residue: %0d %0d %0d %0d", lengths_checked[0],
             lengths_checked[1], lengths_checked[2], lengths_checked[3]);
    for (int r = 0; r < 4; r++) begin
      if (lengths_checked[r] < 20)
        fail($sformatf("only %0d lengths of residue %0d", lengths_checked[r], r));
    end
    if (life_writes_checked < 240) fail($sformatf("only %0d lifetime writes", life_writes_checked));
  endtask

  // Fragments and whole packets of tenants with each default. Tenant 8 + d sends on slots
  // 80 + 4 * d to 83 + 4 * d: a transport SA with a packet limit, a tunnel SA, a deleted transport
  // SA and a transport SA of tenant 20.
  task automatic test_dispatch_fragments();
    default_e defaults[3] = '{DEFAULT_BYPASS, DEFAULT_DROP, DEFAULT_EXCEPTION};
    int unsigned whole[3];
    bit routes = $test$plusargs("routes");
    for (int d = 0; d < 3; d++) begin
      set_tenant(8 + d, 1, 0, 0);
      tenant_defaults[8+d] = defaults[d];
      for (int k = 0; k < 4; k++) begin
        sa_table[80+4*d+k].tenant = tenant_t'(8 + d);
        sa_table[80+4*d+k].dir = DIR_OUT;
        sa_table[80+4*d+k].mode = k == 1 ? MODE_TUNNEL4 : MODE_TRANSPORT;
        sa_table[80+4*d+k].natt = d == 2;

        // Mix UDP encapsulation over the tenants, leaving the limited SA of tenant 9 without it
        if (routes) sa_table[80+4*d+k].natt = k == 0 ? d != 1 : (d + k) % 2 == 1;
      end
      sa_table[80+4*d].packets_hard = 40;
      sa_table[80+4*d].bytes_soft = 30000;
      sa_table[80+4*d+1].tunnel_src = {32'hc6336401, 96'h0};
      sa_table[80+4*d+1].tunnel_dst = {32'hcb007101, 96'h0};
      sa_table[80+4*d+2].deleted = 1'b1;
      sa_table[80+4*d+3].tenant = 20;
      whole[d] = 0;
    end
    for (int k = 0; k < 600; k++) begin
      packet_t p;
      int d;
      int which;
      int pad;
      d = $urandom % 3;
      which = $urandom % 8 < 5 ? 0 : 1 + $urandom % 3;
      while (!new_packet(
          p, 8 + d, DIR_OUT, 60 + $urandom % 1500, ACTION_APPLY, slot_t'(80 + 4 * d + which)
      )) begin
        @(negedge clk);
      end
      p.fragment = $urandom % 2;
      p.l3 = ($urandom % 2) ? L3_IPV6 : L3_IPV4;

      // Unread routing headers come only with IPv6
      if (routes) begin
        p.fragment = $urandom % 3 == 0;
        p.route_unread = $urandom % 2;
        if (p.route_unread) p.l3 = L3_IPV6;
      end
      p.vlans = $urandom % 3;

      // Short frames carry Ethernet padding past the IP length, and a few carry much more
      pad = $urandom % 4 == 0 ? 1 + $urandom % 26 : 0;
      if ($urandom % 16 == 0) pad = 100 + $urandom % 900;
      p.frame_length = p.length + pad;
      if (which == 0 && !takes_default(p)) whole[d]++;
      enqueue(p, LIST_QUEUE, 0);
      if ($urandom % 4 == 0) repeat ($urandom % 6) @(negedge clk);
    end
    $display("cycle %0d: 600 packets enqueued, %0d dispatched", cycle, handed);
    wait_drained(60000);
    for (int d = 0; d < 3; d++) begin
      for (int k = 0; k < 4; k++) begin
        slot_t slot;
        slot = slot_t'(80 + 4 * d + k);
        if (server_seq[slot] != model_seq[slot] || server_life[slot] != model_life[slot]) begin
          fail($sformatf(
               "slot %0d holds sequence %0d, %0d packets and %0d bytes, expected %0d, %0d and %0d",
               slot,
               server_seq[slot],
               server_life[slot].packets,
               server_life[slot].bytes,
               model_seq[slot],
               model_life[slot].packets,
               model_life[slot].bytes
               ));
        end
      end
      if (whole[d] > 40 && !model_life[80+4*d].hard_expired) begin
        fail($sformatf("transport slot %0d never reached its packet limit", 80 + 4 * d));
      end
    end
    $display("fragments taking the default: %0d bypass, %0d drop, %0d exception",
             fragments_seen[DEFAULT_BYPASS], fragments_seen[DEFAULT_DROP],
             fragments_seen[DEFAULT_EXCEPTION]);
    $display("fragments protected on the tunnel SAs: %0d", fragments_protected);
    for (int d = 0; d < 3; d++) begin
      if (fragments_seen[defaults[d]] < 40) begin
        fail($sformatf("only %0d fragments under default %0d", fragments_seen[defaults[d]], d));
      end
    end
    if (fragments_protected < 15) fail("too few fragments protected on the tunnel SAs");
    if (routes) begin
      $display("unread routing headers: %0d taking the default, %0d protected", routes_defaulted,
               routes_protected);
      if (routes_defaulted < 40 || routes_protected < 20) fail("too few unread routing headers");
    end
  endtask

  // Outbound packets that fail their context checks, mixed with good ones, take no sequencing
  // read. Tenant 12 + d sends on slots 100 + 8 * d to 107 + 8 * d: a tunnel SA and a transport SA
  // that protect, then an SA of tenant 21, an inbound SA, a deleted SA, an invalid record, a
  // UDP-encapsulated transport SA that gets only fragments and unread routing headers, and an
  // inbound SA of tenant 21. The failing slots sit near their lease end, so a stray read would
  // also start a renewal.
  localparam int unsigned NO_READ_BASE = 100;

  task automatic test_dispatch_no_seq_read();
    default_e defaults[3] = '{DEFAULT_BYPASS, DEFAULT_DROP, DEFAULT_EXCEPTION};
    int unsigned sent[8];
    seq_t lease_before[SLOTS];
    int unsigned good = 0;
    lease_model   = 1'b1;
    lease_length  = 64;
    lease_latency = 300;

    // Set up three tenants with one default each
    for (int d = 0; d < 3; d++) begin
      set_tenant(12 + d, 1, 0, 0);
      tenant_defaults[12+d] = defaults[d];
      for (int k = 0; k < 8; k++) begin
        slot_t slot;
        slot = slot_t'(NO_READ_BASE + 8 * d + k);
        sa_table[slot].tenant = tenant_t'(12 + d);
        sa_table[slot].dir = DIR_OUT;
        no_read_slot[slot] = k >= 2;
        if (k >= 2) server_lease[slot] = server_seq[slot] + 8;
        lease_before[slot] = server_lease[slot];
      end
      sa_table[NO_READ_BASE+8*d+1].mode = MODE_TRANSPORT;
      sa_table[NO_READ_BASE+8*d+2].tenant = 21;
      sa_table[NO_READ_BASE+8*d+3].dir = DIR_IN;
      sa_table[NO_READ_BASE+8*d+4].deleted = 1'b1;
      sa_table[NO_READ_BASE+8*d+5].valid = 1'b0;
      sa_table[NO_READ_BASE+8*d+6].mode = MODE_TRANSPORT;
      sa_table[NO_READ_BASE+8*d+6].natt = 1'b1;
      sa_table[NO_READ_BASE+8*d+7].tenant = 21;
      sa_table[NO_READ_BASE+8*d+7].dir = DIR_IN;
    end
    for (int k = 0; k < 8; k++) sent[k] = 0;

    // Send good and failing packets at random, some back to back
    for (int n = 0; n < 900; n++) begin
      packet_t p;
      slot_t slot;
      int d;
      int which;
      d = $urandom % 3;
      which = $urandom % 2 ? $urandom % 2 : 2 + $urandom % 6;
      slot = slot_t'(NO_READ_BASE + 8 * d + which);
      while (!new_packet(p, 12 + d, DIR_OUT, 64 + $urandom % 1500, ACTION_APPLY, slot)) begin
        @(negedge clk);
      end
      p.l3 = ($urandom % 2) ? L3_IPV6 : L3_IPV4;
      p.vlans = $urandom % 3;
      case (which)
        0: p.fragment = $urandom % 2;
        1: begin
          p.route_unread = $urandom % 3 == 0;
          if (p.route_unread) p.l3 = L3_IPV6;
        end
        6: begin
          p.fragment = $urandom % 2;
          p.route_unread = !p.fragment || $urandom % 2;
          if (p.route_unread) p.l3 = L3_IPV6;
        end
        default: p.fragment = $urandom % 4 == 0;
      endcase
      sent[which]++;
      enqueue(p, LIST_QUEUE, 0);
      if ($urandom % 4 == 0) repeat ($urandom % 6) @(negedge clk);
      if (n % 300 == 299) begin
        $display("[%0d] %0d packets enqueued, %0d dispatched", cycle, n + 1, handed);
      end
    end
    wait_drained(60000);
    repeat (lease_latency + 20) @(negedge clk);

    // Compare every slot's reads, numbers, counts and lease with the model
    for (int d = 0; d < 3; d++) begin
      for (int k = 0; k < 8; k++) begin
        slot_t slot;
        slot = slot_t'(NO_READ_BASE + 8 * d + k);
        if (server_seq[slot] != model_seq[slot] || server_life[slot] != model_life[slot]) begin
          fail($sformatf(
               "slot %0d holds sequence %0d and %0d packets, expected %0d and %0d",
               slot,
               server_seq[slot],
               server_life[slot].packets,
               model_seq[slot],
               model_life[slot].packets
               ));
        end
        if (!no_read_slot[slot]) good += protected_slot[slot];
        if (no_read_slot[slot] &&
            (out_reads[slot] != 0 || server_lease[slot] != lease_before[slot])) begin
          fail($sformatf(
               "failing slot %0d: %0d outbound reads, lease end %0d, was %0d",
               slot,
               out_reads[slot],
               server_lease[slot],
               lease_before[slot]
               ));
        end
        if (!no_read_slot[slot] && out_reads[slot] < protected_slot[slot]) begin
          fail($sformatf(
               "slot %0d: %0d outbound reads for %0d protected packets",
               slot,
               out_reads[slot],
               protected_slot[slot]
               ));
        end
      end
    end

    // Report what was covered
    $display("packets per slot kind: tunnel %0d, transport %0d, other tenant %0d, inbound %0d",
             sent[0], sent[1], sent[2], sent[3]);
    $display("  deleted %0d, invalid %0d, transport default %0d, other tenant inbound %0d", sent[4],
             sent[5], sent[6], sent[7]);
    $display("reasons checked: none %0d, default %0d, ownership %0d, invalid %0d",
             reasons_seen[DROP_NONE], reasons_seen[DROP_DEFAULT], reasons_seen[DROP_OWNERSHIP],
             reasons_seen[DROP_SA_INVALID]);
    $display("protected on good slots: %0d, defaults taken: %0d bypass, %0d drop, %0d exception",
             good, fragments_seen[DEFAULT_BYPASS], fragments_seen[DEFAULT_DROP],
             fragments_seen[DEFAULT_EXCEPTION]);
    $display("stray outbound reads: %0d, lease renewals: %0d", stray_reads, lease_renewals);
    for (int k = 0; k < 8; k++) begin
      if (sent[k] < 40) fail($sformatf("only %0d packets on slot kind %0d", sent[k], k));
    end
    for (int d = 0; d < 3; d++) begin
      if (fragments_seen[defaults[d]] < 5) begin
        fail($sformatf(
             "only %0d transport defaults under default %0d", fragments_seen[defaults[d]], d));
      end
    end
    if (reasons_seen[DROP_OWNERSHIP] < 100 || reasons_seen[DROP_SA_INVALID] < 100 ||
        reasons_seen[DROP_DEFAULT] < 15) begin
      fail("too few drops of some reason");
    end
    if (lease_renewals != 0) fail($sformatf("%0d lease renewals started", lease_renewals));
  endtask

  // Other tenants keep the scheduler busy while one tenant is flushed
  localparam int unsigned FLUSH_TENANT = 5;
  localparam int unsigned FLUSH_MSHR = 20;

  task automatic background_step();
    packet_t p;
    int t;
    int roll;
    roll = $urandom % 16;
    t = $urandom % 4;
    if (roll < 5) begin
      if (new_packet(p, t, dir_e'($urandom % 2), 64 + $urandom % 1500, ACTION_BYPASS, 0)) begin
        enqueue(p, LIST_QUEUE, 0);
      end
    end else if (roll == 5) begin
      if (new_packet(p, t, DIR_OUT, 64 + $urandom % 1500, ACTION_BYPASS, 0)) begin
        enqueue(p, LIST_MSHR, t);
      end
    end else if (roll == 6 && mshr_order[t].size() != 0) begin
      list_move(LIST_OP_SPLICE_MSHR, t, t, DIR_OUT);
    end else if (roll == 7) begin
      if (new_packet(p, t, dir_e'($urandom % 2), 64 + $urandom % 1500, ACTION_BYPASS, 0)) begin
        enqueue(p, LIST_PENDING, 0);
      end
    end else if (roll == 8 && pending_order[t].size() != 0) begin
      list_move(LIST_OP_PENDING_RETRY, 0, t, DIR_OUT);
    end else begin
      @(negedge clk);
    end
  endtask

  // Queued, pending or parked packet of the flushed tenant, some of them on an SA
  task automatic flush_tenant_packet(int mshr);
    packet_t p;
    dir_e dir;
    action_e action;
    slot_t slot;
    int roll;
    dir = dir_e'($urandom % 2);
    action = ($urandom % 2) ? ACTION_APPLY : ACTION_BYPASS;
    slot = slot_t'(dir == DIR_OUT ? 90 : 91);
    roll = $urandom % 4;
    if (roll == 3) dir = DIR_OUT;
    if (new_packet(p, FLUSH_TENANT, dir, 64 + $urandom % 1500, action, slot)) begin
      enqueue(p, roll == 3 ? LIST_MSHR : (roll == 2 ? LIST_PENDING : LIST_QUEUE), mshr);
    end
  endtask

  function automatic logic flush_tenant_busy();
    logic busy;
    busy = busy_tags[FLUSH_TENANT] != 0 || pending_order[FLUSH_TENANT].size() != 0;
    for (int d = 0; d < DIRS; d++) begin
      if (queue_order[{tenant_t'(FLUSH_TENANT), dir_e'(d)}].size() != 0) busy = 1'b1;
    end
    for (int m = FLUSH_MSHR; m < FLUSH_MSHR + 2; m++) begin
      if (mshr_order[m].size() != 0) busy = 1'b1;
    end
    return busy;
  endfunction

  task automatic test_flush_tenant();
    packet_t p;
    longint  start;
    for (int t = 0; t < 4; t++) set_tenant(t, 1 + t, 0, 0);

    // One packet empties the bucket of the flushed tenant, so its queues wait from then on
    set_tenant(FLUSH_TENANT, 1, 1, 0);
    sa_table[90].tenant = FLUSH_TENANT;
    sa_table[90].dir = DIR_OUT;
    sa_table[91].tenant = FLUSH_TENANT;
    sa_table[91].dir = DIR_IN;
    void'(new_packet(p, FLUSH_TENANT, DIR_OUT, 1500, ACTION_BYPASS, 0));
    enqueue(p, LIST_QUEUE, 0);
    void'(new_packet(p, FLUSH_TENANT, DIR_IN, 1500, ACTION_BYPASS, 0));
    enqueue(p, LIST_QUEUE, 0);
    wait_drained(2000);

    // Fill its queues, pending list and one MSHR list among the traffic of others
    for (int k = 0; k < 300; k++) begin
      if (k % 6 == 0) flush_tenant_packet(FLUSH_MSHR);
      else background_step();
    end
    $display("cycle %0d: flush of tenant %0d starts", cycle, FLUSH_TENANT);
    flush_valid  = 1'b1;
    flush_tenant = tenant_t'(FLUSH_TENANT);

    // Arrivals during the flush are dropped too, and a retry runs on the same pending list
    for (int k = 0; k < 300; k++) begin
      if (k % 6 == 0) flush_tenant_packet(FLUSH_MSHR + 1);
      else if (k == 100) list_move(LIST_OP_PENDING_RETRY, 0, FLUSH_TENANT, DIR_OUT);
      else background_step();
    end

    // Parked packets hold the flush until their fill splices them
    repeat (300) begin
      background_step();
      if (flush_drained) begin
        fail("flush drained while packets were parked");
        break;
      end
    end
    for (int m = FLUSH_MSHR; m < FLUSH_MSHR + 2; m++) begin
      list_move(LIST_OP_SPLICE_MSHR, m, FLUSH_TENANT, DIR_OUT);
    end

    start = cycle;
    while (!flush_drained && cycle - start < 20000) begin
      if ($urandom % 2) background_step();
      else @(negedge clk);
    end
    if (!flush_drained) fail("flush never drained");
    else if (flush_tenant_busy()) fail("flush drained with packets of the tenant left");
    $display("cycle %0d: drained, %0d queued and %0d pending packets flushed", cycle,
             flushed[0][0] + flushed[0][1], flushed[1][0] + flushed[1][1]);
    for (int d = 0; d < DIRS; d++) begin
      if (unlooked[d] != flushed[1][d]) begin
        fail($sformatf(
             "%0d pending packets of direction %0d reported, %0d flushed",
             unlooked[d],
             d,
             flushed[1][d]
             ));
      end
    end
    if (flushed[0][0] + flushed[0][1] < 20 || flushed[1][0] + flushed[1][1] < 5) begin
      fail("too few packets flushed to tell");
    end
    flush_valid = 1'b0;

    // Afterwards the tenant is served again
    set_tenant(FLUSH_TENANT, 1, 0, 0);
    @(negedge clk);
    if (flush_drained) fail("drained held after the request ended");
    for (int k = 0; k < 20; k++) begin
      void'(new_packet(p, FLUSH_TENANT, dir_e'(k % 2), 64 + $urandom % 1500, ACTION_BYPASS, 0));
      enqueue(p, LIST_QUEUE, 0);
    end
    for (int m = 0; m < 4; m++) list_move(LIST_OP_SPLICE_MSHR, m, m, DIR_OUT);
    retry_pending_lists();
    wait_drained(50000);
  endtask

  // Every pop reads one descriptor
  int unsigned desc_reads = 0;
  // A packet parked at its lease end is read again when it is picked again
  logic parks_allowed = 1'b0;
  always @(posedge clk) if (rst_n && desc_read) desc_reads++;

  task automatic test_reset_mid_traffic();
    int weights[8] = '{1, 2, 3, 4, 5, 6, 7, 8};
    dir_e dirs[2] = '{DIR_OUT, DIR_IN};
    for (int t = 0; t < 8; t++) set_tenant(t, weights[t], 0, 0);
    backlog_run(weights, dirs, 3000, 1500);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    // Everything queued is gone with the reset
    for (int q = 0; q < QUEUES; q++) queue_order[q].delete();
    free_pages.delete();
    for (int p = 0; p < PAGES; p++) begin
      page_busy[p] = 1'b0;
      free_pages.push_back(page_t'(p));
    end
    handed   = 0;
    enqueued = 0;
    retried  = 0;
    // An enqueue in the first cycle after reset is taken
    for (int t = 0; t < 8; t++) set_tenant(t, weights[t], 0, 0);
    backlog_run(weights, dirs, 3000, 1500);
    wait_drained(50000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "drr_weights_eight";
    void'($value$plusargs("watchdog=%d", watchdog));
    drr_quantum = 16'd1024;
    inflight_out = 24'd65536;
    inflight_in = 24'd65536;
    return_valid = 1'b0;
    return_dir = DIR_OUT;
    return_length = '0;
    flush_valid = 1'b0;
    flush_tenant = '0;
    for (int l = 0; l < LANES; l++) lane_blocks[l] = 0;
    for (int p = 0; p < PAGES; p++) begin
      page_busy[p] = 1'b0;
      free_pages.push_back(page_t'(p));
    end
    for (int t = 0; t < TENANTS; t++) tenant_defaults[t] = DEFAULT_DROP;
    plain_sas();
    apply_reset();
    $display("test %s starts", test_name);
    case (test_name)
      "drr_weights_eight": test_drr_weights_eight();
      "drr_two_way_congested": test_drr_two_way_congested();
      "drr_progress_bound": test_drr_progress_bound();
      "token_bucket_rate": test_token_bucket_rate();
      "inflight_limit": test_inflight_limit();
      "mshr_splice_order": test_mshr_splice_order();
      "mshr_splice_drop": test_mshr_splice_drop();
      "pending_retry_order": test_pending_retry_order();
      "pending_retry_cap": test_pending_retry_cap();
      "dispatch_drops": test_dispatch_drops();
      "lease_wait": test_lease_wait();
      "lease_fill_hold": test_lease_fill_hold();
      "lease_end_full_rate": test_lease_end_full_rate();
      "lease_end_two_sas": test_lease_end_two_sas();
      "lease_end_random": test_lease_end_random();
      "lease_hold_empty_splice": test_lease_hold_empty_splice();
      "dispatch_templates": test_dispatch_templates();
      "reset_mid_traffic": test_reset_mid_traffic();
      "dispatch_out_length": test_dispatch_out_length();
      "dispatch_fragments": test_dispatch_fragments();
      "dispatch_no_seq_read": test_dispatch_no_seq_read();
      "flush_tenant": test_flush_tenant();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (20) @(negedge clk);
    $display("%0d packets enqueued, %0d dispatched, %0d retried, %0d descriptor reads", enqueued,
             handed, retried, desc_reads);
    if (test_name != "reset_mid_traffic" && handed + retried == enqueued &&
        (parks_allowed ? desc_reads < enqueued : desc_reads != enqueued)) begin
      fail($sformatf("%0d descriptor reads for %0d packets", desc_reads, handed + retried));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
