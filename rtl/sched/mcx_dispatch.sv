// Dispatch pipeline
module mcx_dispatch
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      pick_valid,
    input  logic      pick_flush,
    input  logic      pick_pending,
    output logic      pick_ready,
    input  pkt_desc_t read_desc,

    // Flushed packets as they take their tags
    output logic     flushed_valid,
    output logic     flushed_pending,
    output dir_e     flushed_dir,
    output pkt_len_t flushed_length,

    // ESP growth of each outbound packet sent to a lane
    output logic                  growth_valid,
    output queue_t                growth_queue,
    output logic   [GROWTH_W-1:0] growth_bytes,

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
  logic s4_valid;
  logic s1_flush;
  logic s2_flush;
  logic s3_flush;
  logic s4_flush;
  logic s1_pending;
  logic s2_pending;
  logic s3_pending;
  logic s4_pending;
  pkt_desc_t s2_desc;
  pkt_desc_t s3_desc;
  pkt_desc_t s4_desc;
  crypto_ctx_t s4_ctx;
  logic s4_apply;
  check_t s4_check;
  key_material_t s4_keys;
  logic dst_match;

  // Check queue and credits
  logic [CREDIT_W-1:0] credits_used;
  logic precheck_push;
  precheck_req_t precheck_in;
  logic check_valid;
  logic check_ready;
  check_t check_head;
  // Credits keep both queues from filling, and their checkers see the ready
  // verilator lint_off UNUSEDSIGNAL
  logic check_in_ready;
  logic key_in_ready;
  logic [CREDIT_W-1:0] check_count;
  logic [$clog2(KEY_DEPTH+1)-1:0] key_count;
  logic precheck_in_ready;
  logic [$clog2(PRECHECK_DEPTH+1)-1:0] precheck_count;
  logic template_in_ready;
  logic [$clog2(JOB_DEPTH+1)-1:0] template_count;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  // verilator lint_on UNUSEDSIGNAL

  // Inbound pre-checks, issued ahead of the decision stage
  logic precheck_valid;
  logic precheck_issue;
  precheck_req_t precheck_head;

  // Decision
  logic r_fire;
  // The header template takes the configuration and descriptor of the decided packet
  // verilator lint_off UNUSEDSIGNAL
  check_t r_check;
  // verilator lint_on UNUSEDSIGNAL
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
  logic [LANES-1:0][PKT_LEN_W-1:0] pending_blocks;
  logic [PKT_LEN_W-1:0] h_blocks;
  logic key_valid;
  logic key_ready;
  key_material_t key_head;
  logic key_pop;

  // Header template, built while the tag is taken
  crypto_ctx_t hdr_ctx;
  logic template_push;
  lane_job_t template_in;
  logic template_valid;
  lane_job_t template_head;

  // Jobs in order, each waiting for its template, keys and lane
  logic job_push;
  logic job_in_ready;
  job_entry_t job_in;
  logic job_valid;
  // The page of the head job is read only by its checker
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t job_head;
  // verilator lint_on UNUSEDSIGNAL
  logic j_ready;
  logic j_fire;
  logic [KEY_SLOT_W-1:0] key_slot[LANES];

  // -----------------------------------------------------------------------------------------
  // Context read and the checks that need only the context

  assign ctx.req_valid = s1_valid && !s1_flush && read_desc.action == ACTION_APPLY;
  assign ctx.req_slot = read_desc.slot;
  assign ctx.req_version = read_desc.version;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= pick_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_flush   <= pick_flush;
    s1_pending <= pick_pending;
    if (s1_valid) begin
      s2_desc <= read_desc;
      s2_flush <= s1_flush;
      s2_pending <= s1_pending;
    end
    if (s2_valid) begin
      s3_desc <= s2_desc;
      s3_flush <= s2_flush;
      s3_pending <= s2_pending;
    end
  end

  // Register the context where it enters the unit, so no path runs on from the cache's read
  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_desc <= s3_desc;
      s4_flush <= s3_flush;
      s4_pending <= s3_pending;
      s4_ctx <= ctx.resp_ctx;
    end
  end

  // A flushed packet reads no context and only takes a tag
  assign s4_apply  = s4_desc.action == ACTION_APPLY && !s4_flush;

  // Both fields hold an IPv4 address in bits 127:96
  assign dst_match = s4_ctx.cfg.tunnel_dst == s4_desc.dst_addr;

  always_comb begin
    s4_check = '0;
    s4_check.desc = s4_desc;
    s4_check.apply = s4_apply;
    s4_check.flushed = s4_flush;
    s4_check.flush_pending = s4_flush && s4_pending;

    // A packet from a queue passed lookup, so an apply packet holds a pin on its line
    s4_check.flush_pinned = s4_flush && !s4_pending && s4_desc.action == ACTION_APPLY;
    if (s4_apply) begin
      s4_check.owner_fail = s4_ctx.cfg.valid && s4_ctx.cfg.tenant != s4_desc.pkt.tenant;
      s4_check.dst_fail = s4_desc.pkt.dir == DIR_IN && !dst_match;
      s4_check.invalid_fail = !s4_ctx.cfg.valid || s4_ctx.deleted ||
          s4_ctx.cfg.dir != s4_desc.pkt.dir;
      s4_check.cfg = s4_ctx.cfg;

      // Only an inbound packet that passes the context checks takes a window read
      s4_check.precheck = s4_desc.pkt.dir == DIR_IN && !s4_check.owner_fail &&
          !s4_check.dst_fail && !s4_check.invalid_fail;

      // Limits less this packet, so the decision is one compare
      s4_check.bytes_hard_on = s4_ctx.limits.bytes_hard != '0;
      s4_check.packets_hard_on = s4_ctx.limits.packets_hard != '0;
      s4_check.bytes_soft_on = s4_ctx.limits.bytes_soft != '0;
      s4_check.packets_soft_on = s4_ctx.limits.packets_soft != '0;
      s4_check.bytes_hard_room = $signed({1'b0, s4_ctx.limits.bytes_hard}) -
          $signed((SEQ_W + 1)'(s4_desc.pkt.length));
      s4_check.packets_hard_room = $signed({1'b0, s4_ctx.limits.packets_hard}) - 1;
      s4_check.bytes_soft_room = $signed({1'b0, s4_ctx.limits.bytes_soft}) -
          $signed((SEQ_W + 1)'(s4_desc.pkt.length));
      s4_check.packets_soft_room = $signed({1'b0, s4_ctx.limits.packets_soft}) - 1;
    end
  end

  assign s4_keys = '{
          aes256: s4_ctx.cfg.suite == SUITE_GCM256 || s4_ctx.cfg.suite == SUITE_GMAC256,
          round_keys: s4_ctx.round_keys,
          h_powers: s4_ctx.h_powers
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

  mcx_fifo_ram #(
      .WIDTH ($bits(check_t)),
      .DEPTH (CHECK_DEPTH),
      .BYPASS(1'b1)
  ) u_check_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_valid),
      .in_ready (check_in_ready),
      .in_data  (s4_check),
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
      .in_valid (s4_valid && s4_apply),
      .in_ready (key_in_ready),
      .in_data  (s4_keys),
      .out_valid(key_valid),
      .out_ready(key_ready),
      .out_data (key_head),
      .count    (key_count)
  );

  assign key_ready = key_pop;

  // Pre-check requests in packet order
  assign precheck_push = s4_valid && s4_check.precheck;
  assign precheck_in = '{
          slot: s4_desc.slot,
          esn: s4_ctx.cfg.esn,
          window: s4_ctx.cfg.window,
          seq_low: s4_desc.seq_low
      };

  mcx_fifo #(
      .WIDTH($bits(precheck_req_t)),
      .DEPTH(PRECHECK_DEPTH)
  ) u_precheck_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (precheck_push),
      .in_ready (precheck_in_ready),
      .in_data  (precheck_in),
      .out_valid(precheck_valid),
      .out_ready(precheck_issue),
      .out_data (precheck_head),
      .count    (precheck_count)
  );

  // -----------------------------------------------------------------------------------------
  // Sequence and lifetime reads, then every drop check before any state changes

  mcx_dispatch_decide u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .check_valid   (check_valid),
      .check_ready   (check_ready),
      .check_head    (check_head),
      .precheck_valid(precheck_valid),
      .precheck_issue(precheck_issue),
      .precheck_head (precheck_head),
      .h_valid       (h_valid),
      .h_fire        (h_fire),
      .key_pop       (key_pop),
      .r_fire        (r_fire),
      .r_check       (r_check),
      .r_hand        (r_hand),
      .growth_valid  (growth_valid),
      .growth_queue  (growth_queue),
      .growth_bytes  (growth_bytes),
      .seq           (seq),
      .life          (life)
  );

  // -----------------------------------------------------------------------------------------
  // Header template, three cycles after the decision

  always_comb begin
    hdr_ctx = '0;
    hdr_ctx.cfg = r_check.cfg;
  end

  mcx_esp_hdr u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (1'b1),
      .in_valid (r_fire && r_hand.to_lane),
      .in_ctx   (hdr_ctx),
      .in_desc  (r_check.desc),
      .in_seq   (r_hand.seq),
      .out_valid(template_push),
      .out_job  (template_in)
  );

  mcx_fifo_ram #(
      .WIDTH ($bits(lane_job_t)),
      .DEPTH (JOB_DEPTH),
      .BYPASS(1'b1)
  ) u_template_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (template_push),
      .in_ready (template_in_ready),
      .in_data  (template_in),
      .out_valid(template_valid),
      .out_ready(j_fire),
      .out_data (template_head),
      .count    (template_count)
  );

  // -----------------------------------------------------------------------------------------
  // Commit tag, then the least loaded lane under its limit

  // Jobs given a lane but not yet taken count as queued there
  assign h_blocks = PKT_LEN_W'(((PKT_LEN_W + 1)'(h_hand.length) + (PKT_LEN_W + 1)'(15)) >> 4);

  for (genvar l = 0; l < LANES; l++) begin : g_lane_state
    assign lane_ready[l] = lane[l].ready;
    assign lane_queued[l] = PKT_LEN_W'(lane[l].queued_blocks) + pending_blocks[l] +
        (h_valid && h_hand.to_lane && h_lane_valid && h_lane == LANE_W'(l) ? h_blocks : '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_blocks[l] <= '0;
      end else begin
        pending_blocks[l] <= pending_blocks[l] +
            (job_push && h_lane == LANE_W'(l) ? h_blocks : '0) -
            (j_fire && job_head.lane == LANE_W'(l) ? job_head.blocks : '0);
      end
    end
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
  // A dropped packet frees its keys once every job ahead of it has left
  always_comb begin
    if (h_hand.to_lane) begin
      h_go = h_lane_valid && job_in_ready;
    end else if (h_hand.keys_held) begin
      h_go = !job_valid && key_valid;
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

      // Choose the lane once, and only for a packet that waits for one. A dropped packet offers
      // its tag at once, so its lane field must not move while the tag waits.
      if (h_valid && h_hand.to_lane && !h_fire && !r_fire && !h_lane_valid && least_found) begin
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
  assign tag.out_length = h_hand.out_length;
  assign tag.seq = h_hand.seq;
  assign tag.window = h_hand.window;

  assign flushed_valid = h_fire && h_hand.flushed;
  assign flushed_pending = h_hand.flush_pending;
  assign flushed_dir = h_hand.dir;
  assign flushed_length = h_hand.length;

  // -----------------------------------------------------------------------------------------
  // Lane job, with its template and keys at the heads of their queues

  assign job_push = h_fire && h_hand.to_lane;
  assign job_in = '{tag: tag.free_tag, lane: h_lane, head: h_hand.head, blocks: h_blocks};

  mcx_fifo #(
      .WIDTH($bits(job_entry_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(j_fire),
      .out_data (job_head),
      .count    (job_count)
  );

  assign j_ready = job_valid && template_valid && key_valid;
  assign j_fire  = j_ready && lane_ready[job_head.lane];
  assign key_pop = j_fire || (h_fire && h_hand.keys_held && !h_hand.to_lane);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        key_slot[l] <= '0;
      end
    end else if (j_fire) begin
      key_slot[job_head.lane] <= key_slot[job_head.lane] + 1'b1;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane[l].valid = j_ready && job_head.lane == LANE_W'(l);
    assign lane[l].keys  = key_head;
    always_comb begin
      lane[l].job = template_head;
      lane[l].job.tag = job_head.tag;
      lane[l].job.key_load = 1'b1;
      lane[l].job.key_slot = key_slot[l];
    end
  end

endmodule
