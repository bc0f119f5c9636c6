// Dispatch pipeline
module mcx_dispatch
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      pick_valid,
    output logic      pick_ready,
    input  pkt_desc_t read_desc,

    mcx_ctx_rd_if.client       ctx,
    mcx_seq_dispatch_if.client seq,
    mcx_life_if.client         life,
    mcx_tag_if.source          tag,
    mcx_lane_job_if.source     lane[LANES]
);

  // Context read
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  pkt_desc_t s2_desc;
  pkt_desc_t s3_desc;
  logic s3_apply;
  check_t s3_check;
  key_material_t s3_keys;
  logic dst_match;

  // Check queue and credits
  logic [CREDIT_W-1:0] credits_used;
  logic check_valid;
  logic check_ready;
  check_t check_head;
  // Credits keep both queues from filling, and their checkers see the ready
  // verilator lint_off UNUSEDSIGNAL
  logic check_in_ready;
  logic key_in_ready;
  logic [CREDIT_W-1:0] check_count;
  logic [$clog2(KEY_DEPTH+1)-1:0] key_count;
  // verilator lint_on UNUSEDSIGNAL

  // Decision
  logic r_valid;
  check_t r_check;
  logic r_fire;
  logic r_enter;
  // The read takes a few fields of the check entry
  // verilator lint_off UNUSEDSIGNAL
  check_t request_check;
  // verilator lint_on UNUSEDSIGNAL
  logic request_from_r;
  record_t record_1;
  // Events need no forwarding
  // verilator lint_off UNUSEDSIGNAL
  record_t record_2;
  // verilator lint_on UNUSEDSIGNAL
  record_t r_record;
  seq_t seq_now;
  life_count_t count_now;
  logic outbound;
  logic expired;
  logic replay;
  logic overflow;
  logic hard_hit;
  logic soft_hit;
  logic lease_wait;
  drop_reason_e reason;
  pkt_len_t r_length;
  hand_t r_hand;

  // Tag and lane handoff
  logic h_valid;
  hand_t h_hand;
  logic h_lane_valid;
  lane_t h_lane;
  logic h_go;
  logic h_fire;
  logic least_found;
  lane_t least_lane;
  logic [LANES-1:0] lane_ready;
  logic [LANES-1:0][PKT_LEN_W-1:0] lane_queued;
  logic [PKT_LEN_W-1:0] j_blocks;
  logic [PKT_LEN_W-1:0] h_blocks;
  logic key_valid;
  logic key_ready;
  key_material_t key_head;
  logic key_pop;

  // Lane job register
  logic j_valid;
  lane_t j_lane;
  lane_job_t j_job;
  logic j_fire;
  logic [KEY_SLOT_W-1:0] key_slot[LANES];

  // -----------------------------------------------------------------------------------------
  // Context read and the checks that need only the context

  assign ctx.req_valid = s1_valid && read_desc.action == ACTION_APPLY;
  assign ctx.req_slot = read_desc.slot;
  assign ctx.req_version = read_desc.version;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= pick_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_desc <= read_desc;
    end
    if (s2_valid) begin
      s3_desc <= s2_desc;
    end
  end

  assign s3_apply = s3_desc.action == ACTION_APPLY;

  // An IPv4 address sits in the low word of the packet field and the top word of the context
  always_comb begin
    if (s3_desc.l3 == L3_IPV4) begin
      dst_match = ctx.resp_ctx.cfg.tunnel_dst == {s3_desc.dst_addr[31:0], 96'h0};
    end else begin
      dst_match = ctx.resp_ctx.cfg.tunnel_dst == s3_desc.dst_addr;
    end
  end

  always_comb begin
    s3_check = '0;
    s3_check.desc = s3_desc;
    s3_check.apply = s3_apply;
    if (s3_apply) begin
      s3_check.owner_fail = ctx.resp_ctx.cfg.valid && ctx.resp_ctx.cfg.tenant != s3_desc.pkt.tenant;
      s3_check.dst_fail = s3_desc.pkt.dir == DIR_IN && !dst_match;
      s3_check.invalid_fail = !ctx.resp_ctx.cfg.valid || ctx.resp_ctx.deleted ||
          ctx.resp_ctx.cfg.dir != s3_desc.pkt.dir;
      s3_check.suite = ctx.resp_ctx.cfg.suite;
      s3_check.mode = ctx.resp_ctx.cfg.mode;
      s3_check.natt = ctx.resp_ctx.cfg.natt;
      s3_check.esn = ctx.resp_ctx.cfg.esn;
      s3_check.window = ctx.resp_ctx.cfg.window;
      s3_check.salt = ctx.resp_ctx.cfg.salt;

      // Limits less this packet, so the decision is one compare
      s3_check.bytes_hard_on = ctx.resp_ctx.limits.bytes_hard != '0;
      s3_check.packets_hard_on = ctx.resp_ctx.limits.packets_hard != '0;
      s3_check.bytes_soft_on = ctx.resp_ctx.limits.bytes_soft != '0;
      s3_check.packets_soft_on = ctx.resp_ctx.limits.packets_soft != '0;
      s3_check.bytes_hard_room = $signed({1'b0, ctx.resp_ctx.limits.bytes_hard}) -
          $signed((SEQ_W + 1)'(s3_desc.pkt.length));
      s3_check.packets_hard_room = $signed({1'b0, ctx.resp_ctx.limits.packets_hard}) - 1;
      s3_check.bytes_soft_room = $signed({1'b0, ctx.resp_ctx.limits.bytes_soft}) -
          $signed((SEQ_W + 1)'(s3_desc.pkt.length));
      s3_check.packets_soft_room = $signed({1'b0, ctx.resp_ctx.limits.packets_soft}) - 1;
    end
  end

  assign s3_keys = '{
          aes256:
          ctx.resp_ctx.cfg.suite
          ==
          SUITE_GCM256
          ||
          ctx.resp_ctx.cfg.suite
          ==
          SUITE_GMAC256,
          round_keys: ctx.resp_ctx.round_keys,
          h_powers: ctx.resp_ctx.h_powers
      };

  // Credits cover every packet from the pick to the check queue output
  assign pick_ready = credits_used < CREDIT_W'(CHECK_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      credits_used <= credits_used + CREDIT_W'(pick_valid) - CREDIT_W'(check_valid && check_ready);
    end
  end

  mcx_fifo #(
      .WIDTH($bits(check_t)),
      .DEPTH(CHECK_DEPTH)
  ) u_check_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_valid),
      .in_ready (check_in_ready),
      .in_data  (s3_check),
      .out_valid(check_valid),
      .out_ready(check_ready),
      .out_data (check_head),
      .count    (check_count)
  );

  // Keys wait in RAM until their lane takes the job
  mcx_fifo_ram #(
      .WIDTH($bits(key_material_t)),
      .DEPTH(KEY_DEPTH)
  ) u_key_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_valid && s3_apply),
      .in_ready (key_in_ready),
      .in_data  (s3_keys),
      .out_valid(key_valid),
      .out_ready(key_ready),
      .out_data (key_head),
      .count    (key_count)
  );

  assign key_ready = key_pop;

  // -----------------------------------------------------------------------------------------
  // Sequence and lifetime reads, then every drop check before any state changes

  // Read for the packet entering the decision stage, or again for one that waits there
  assign r_enter = check_valid && (!r_valid || r_fire);
  assign check_ready = r_enter;
  assign request_from_r = r_valid && !r_fire;
  assign request_check = request_from_r ? r_check : check_head;

  assign seq.req_valid = (request_from_r || r_enter) && request_check.apply;
  assign seq.req_dir = request_check.desc.pkt.dir;
  assign seq.req_slot = request_check.desc.slot;
  assign seq.req_esn = request_check.esn;
  assign seq.req_window = request_check.window;
  assign seq.req_seq_low = request_check.desc.seq_low;
  assign life.req_valid = seq.req_valid;
  assign life.req_slot = request_check.desc.slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else if (r_enter) begin
      r_valid <= 1'b1;
    end else if (r_fire) begin
      r_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_enter) begin
      r_check <= check_head;
    end
  end

  // Forward the two decisions that the reads could not see yet
  always_comb begin
    seq_now   = seq.resp_seq;
    count_now = life.resp_count;
    if (record_2.seq_valid && record_2.slot == r_check.desc.slot) begin
      seq_now = record_2.next_seq;
    end
    if (record_2.life_valid && record_2.slot == r_check.desc.slot) begin
      count_now = record_2.count;
    end
    if (record_1.seq_valid && record_1.slot == r_check.desc.slot) begin
      seq_now = record_1.next_seq;
    end
    if (record_1.life_valid && record_1.slot == r_check.desc.slot) begin
      count_now = record_1.count;
    end
  end

  assign r_length = r_check.desc.pkt.length;
  assign outbound = r_check.desc.pkt.dir == DIR_OUT;
  assign expired = count_now.hard_expired;
  assign replay = !outbound && seq.resp_replay;
  assign overflow = outbound && (r_check.esn ? seq_now == '0 : seq_now[SEQ_W-1:32] != '0);
  assign hard_hit = outbound && ((r_check.bytes_hard_on && $signed(
      {1'b0, count_now.bytes}
  ) > r_check.bytes_hard_room) || (r_check.packets_hard_on && $signed(
      {1'b0, count_now.packets}
  ) > r_check.packets_hard_room));
  assign soft_hit = (r_check.bytes_soft_on && $signed(
      {1'b0, count_now.bytes}
  ) >= r_check.bytes_soft_room) || (r_check.packets_soft_on && $signed(
      {1'b0, count_now.packets}
  ) >= r_check.packets_soft_room);

  // Drop reasons in the order of the specification
  always_comb begin
    reason = DROP_NONE;
    if (!r_check.apply) begin
      reason = r_check.desc.action == ACTION_DROP ? r_check.desc.drop_reason : DROP_NONE;
    end else if (r_check.owner_fail) begin
      reason = DROP_OWNERSHIP;
    end else if (r_check.dst_fail) begin
      reason = DROP_DST_MISMATCH;
    end else if (r_check.invalid_fail) begin
      reason = DROP_SA_INVALID;
    end else if (expired) begin
      reason = DROP_HARD_LIFE;
    end else if (replay) begin
      reason = DROP_REPLAY;
    end else if (overflow) begin
      reason = DROP_SEQ_OVERFLOW;
    end else if (hard_hit) begin
      reason = DROP_HARD_LIFE;
    end
  end

  assign lease_wait = r_check.apply && outbound && reason == DROP_NONE &&
      seq_now == seq.resp_lease_end;
  assign r_fire = r_valid && !lease_wait && (!h_valid || h_fire);

  // Outbound state written by this decision
  always_comb begin
    r_record = '0;
    r_record.slot = r_check.desc.slot;
    r_record.next_seq = seq_now + 1'b1;
    r_record.count = count_now;
    if (r_check.apply && outbound) begin
      if (reason == DROP_NONE) begin
        r_record.seq_valid = 1'b1;
        r_record.life_valid = 1'b1;
        r_record.count.bytes = count_now.bytes + SEQ_W'(r_length);
        r_record.count.packets = count_now.packets + 1'b1;
        r_record.soft_crossed = soft_hit && !count_now.soft_raised;
        r_record.count.soft_raised = count_now.soft_raised || soft_hit;
      end else if (reason == DROP_SEQ_OVERFLOW || (reason == DROP_HARD_LIFE && !expired)) begin
        r_record.life_valid = 1'b1;
        r_record.count.hard_expired = 1'b1;
        r_record.hard_crossed = reason == DROP_HARD_LIFE;
        r_record.seq_overflow = reason == DROP_SEQ_OVERFLOW;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_1 <= '0;
      record_2 <= '0;
    end else begin
      record_1 <= r_fire ? r_record : '0;
      record_2 <= record_1;
    end
  end

  assign seq.take_valid = record_1.seq_valid;
  assign seq.take_slot = record_1.slot;
  assign seq.take_next = record_1.next_seq;
  assign life.write_valid = record_1.life_valid;
  assign life.write_slot = record_1.slot;
  assign life.write_count = record_1.count;
  assign life.write_soft_crossed = record_1.soft_crossed;
  assign life.write_hard_crossed = record_1.hard_crossed;
  assign life.write_seq_overflow = record_1.seq_overflow;

  // Tag and job fields of the decided packet
  always_comb begin
    r_hand = '0;
    r_hand.chain_is_sa = r_check.apply;
    r_hand.slot = r_check.desc.slot;
    r_hand.tenant = r_check.desc.pkt.tenant;
    r_hand.dir = r_check.desc.pkt.dir;
    r_hand.sa = r_check.desc.pkt.sa;
    r_hand.sa_valid = r_check.desc.pkt.sa_valid;
    r_hand.version = r_check.desc.version;
    r_hand.host_status = r_check.desc.host_status;
    r_hand.drop_reason = reason;
    r_hand.to_lane = r_check.apply && reason == DROP_NONE;
    r_hand.keys_held = r_check.apply;
    r_hand.head = r_check.desc.pkt.head;
    r_hand.tail = r_check.desc.pkt.tail;
    r_hand.pages = r_check.desc.pkt.pages;
    r_hand.length = r_length;
    r_hand.window = r_check.window;
    r_hand.mode = r_check.mode;
    r_hand.gmac = r_check.suite == SUITE_GMAC128 || r_check.suite == SUITE_GMAC256;
    r_hand.natt = r_check.natt;
    r_hand.esn = r_check.esn;
    r_hand.l3 = r_check.desc.l3;
    r_hand.spi = r_check.desc.spi;
    r_hand.payload_offset = r_check.desc.payload_offset;
    r_hand.next_header_offset = r_check.desc.next_header_offset;

    if (reason != DROP_NONE) begin
      r_hand.dest = DEST_NONE;
    end else if (r_check.desc.action == ACTION_EXCEPTION || !outbound) begin
      r_hand.dest = DEST_HOST;
    end else begin
      r_hand.dest = DEST_NET;
    end

    // Outbound IVs are the sequence number, and IPv6 with UDP encapsulation never cuts through
    if (outbound) begin
      r_hand.seq = r_check.apply ? seq_now : '0;
      r_hand.nonce = {r_check.salt, seq_now};
      r_hand.strip_offset = r_check.desc.insert_offset;
      r_hand.cut_through_ok = !(r_check.natt && (r_check.mode == MODE_TUNNEL6 ||
          (r_check.mode == MODE_TRANSPORT && r_check.desc.l3 == L3_IPV6)));
      if (r_check.mode == MODE_TUNNEL4 || r_check.mode == MODE_TUNNEL6) begin
        r_hand.next_header = r_check.desc.l3 == L3_IPV6 ? 8'd41 : 8'd4;
      end
    end else begin
      r_hand.seq = r_check.apply ? seq.resp_seq : '0;
      r_hand.nonce = {r_check.salt, r_check.desc.iv};
      r_hand.strip_offset = r_check.desc.esp_offset;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Commit tag, then the least loaded lane under its limit

  // Jobs held here for a lane count as queued there
  assign j_blocks = PKT_LEN_W'(((PKT_LEN_W + 1)'(j_job.length) + (PKT_LEN_W + 1)'(15)) >> 4);
  assign h_blocks = PKT_LEN_W'(((PKT_LEN_W + 1)'(h_hand.length) + (PKT_LEN_W + 1)'(15)) >> 4);

  for (genvar l = 0; l < LANES; l++) begin : g_lane_state
    assign lane_ready[l] = lane[l].ready;
    assign lane_queued[l] = PKT_LEN_W'(lane[l].queued_blocks) +
        (j_valid && j_lane == LANE_W'(l) ? j_blocks : '0) +
        (h_valid && h_hand.to_lane && h_lane_valid && h_lane == LANE_W'(l) ? h_blocks : '0);
  end

  always_comb begin
    least_found = 1'b0;
    least_lane  = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lane_queued[l] < PKT_LEN_W'(LANE_QUEUE_LIMIT_BLOCKS) &&
          (!least_found || lane_queued[l] < lane_queued[least_lane])) begin
        least_found = 1'b1;
        least_lane  = LANE_W'(l);
      end
    end
  end

  // Each condition below stays true once true while the packet waits, so valid is held
  always_comb begin
    if (h_hand.to_lane) begin
      h_go = h_lane_valid && (!j_valid || j_fire);
    end else if (h_hand.keys_held) begin
      h_go = !j_valid && key_valid;
    end else begin
      h_go = 1'b1;
    end
  end

  assign h_fire = h_valid && h_go && tag.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
      h_lane_valid <= 1'b0;
      h_lane <= '0;
    end else begin
      if (r_fire) begin
        h_valid <= 1'b1;
        h_lane_valid <= least_found;
        h_lane <= least_lane;
      end else if (h_fire) begin
        h_valid <= 1'b0;
      end

      // Choose the lane once, so the tag fields stay stable
      if (h_valid && !h_fire && !r_fire && !h_lane_valid && least_found) begin
        h_lane_valid <= 1'b1;
        h_lane <= least_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      h_hand <= r_hand;
    end
  end

  assign tag.valid = h_valid && h_go;
  assign tag.chain_is_sa = h_hand.chain_is_sa;
  assign tag.chain_slot = h_hand.slot;
  assign tag.tenant = h_hand.tenant;
  assign tag.dir = h_hand.dir;
  assign tag.sa = h_hand.sa;
  assign tag.sa_valid = h_hand.sa_valid;
  assign tag.version = h_hand.version;
  assign tag.dest = h_hand.dest;
  assign tag.host_status = h_hand.host_status;
  assign tag.drop_reason = h_hand.drop_reason;
  assign tag.to_lane = h_hand.to_lane;
  assign tag.lane = h_lane;
  assign tag.cut_through_ok = h_hand.cut_through_ok;
  assign tag.head = h_hand.head;
  assign tag.tail = h_hand.tail;
  assign tag.pages = h_hand.pages;
  assign tag.length = h_hand.length;
  assign tag.out_length = h_hand.length;
  assign tag.seq = h_hand.seq;
  assign tag.window = h_hand.window;

  // -----------------------------------------------------------------------------------------
  // Lane job, with its keys at the head of the key queue

  assign j_fire = j_valid && key_valid && lane_ready[j_lane];
  assign key_pop = j_fire || (h_fire && h_hand.keys_held && !h_hand.to_lane);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j_valid <= 1'b0;
      j_lane  <= '0;
      for (int l = 0; l < LANES; l++) begin
        key_slot[l] <= '0;
      end
    end else begin
      if (h_fire && h_hand.to_lane) begin
        j_valid <= 1'b1;
        j_lane  <= h_lane;
      end else if (j_fire) begin
        j_valid <= 1'b0;
      end
      if (j_fire) begin
        key_slot[j_lane] <= key_slot[j_lane] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (h_fire && h_hand.to_lane) begin
      j_job <= '0;
      j_job.tag <= tag.free_tag;
      j_job.head <= h_hand.head;
      j_job.pages <= h_hand.pages;
      j_job.length <= h_hand.length;
      j_job.dir <= h_hand.dir;
      j_job.mode <= h_hand.mode;
      j_job.gmac <= h_hand.gmac;
      j_job.natt <= h_hand.natt;
      j_job.esn <= h_hand.esn;
      j_job.inner_l3 <= h_hand.l3;
      j_job.key_load <= 1'b1;
      j_job.nonce <= h_hand.nonce;
      j_job.spi <= h_hand.spi;
      j_job.seq <= h_hand.seq;
      j_job.strip_offset <= h_hand.strip_offset;
      j_job.payload_offset <= h_hand.payload_offset;
      j_job.next_header_offset <= h_hand.next_header_offset;
      j_job.next_header <= h_hand.next_header;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane[l].valid = j_valid && key_valid && j_lane == LANE_W'(l);
    assign lane[l].keys  = key_head;
    always_comb begin
      lane[l].job = j_job;
      lane[l].job.key_slot = key_slot[l];
    end
  end

endmodule
