// Dispatch decision stage
module mcx_dispatch_decide
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Check queue head
    input  logic   check_valid,
    output logic   check_ready,
    input  check_t check_head,

    // Pre-check queue head
    input  logic          precheck_valid,
    output logic          precheck_issue,
    input  precheck_req_t precheck_head,

    // Decided packet, handed to the tag stage
    input  logic   h_valid,
    input  logic   h_fire,
    input  logic   key_pop,
    output logic   r_fire,
    output check_t r_check,
    output hand_t  r_hand,

    // ESP growth of each outbound packet sent to a lane
    output logic                  growth_valid,
    output queue_t                growth_queue,
    output logic   [GROWTH_W-1:0] growth_bytes,

    // Lease-end hold of the packet in the decision stage
    input logic park_room,
    input logic park_held,
    input logic park_parking,

    // Packet leaving the decision stage, with the hold it opens or the parking it takes
    output logic    decided_open,
    output logic    decided_park,
    output logic    decided_pending,
    output page_t   decided_page,
    output pkt_len_t decided_length,
    output slot_t   decided_slot,
    output tenant_t decided_tenant,

    mcx_seq_dispatch_if.client seq,
    mcx_life_if.client         life
);

  localparam int unsigned Ipv4HeaderBytes = 20;
  localparam int unsigned Ipv6HeaderBytes = 40;

  // Pre-check answers
  logic result_valid;
  logic result_pop;
  precheck_result_t result_in;
  precheck_result_t result_head;
  // Credits keep the result queue from filling, and its checker sees the ready
  // verilator lint_off UNUSEDSIGNAL
  logic result_in_ready;
  logic [$clog2(PRECHECK_DEPTH+1)-1:0] result_count;
  // verilator lint_on UNUSEDSIGNAL

  // Decision
  logic r_valid;
  logic outbound_read;
  logic r_enter;
  logic r_ready;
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
  logic lease_near;
  logic lease_end_hit;
  logic out_apply;
  logic park;
  logic lease_arm;
  logic early_stop;
  drop_reason_e early_reason;
  drop_reason_e late_reason;
  drop_reason_e reason;
  logic protect;
  logic default_drop;
  logic default_host;
  pkt_len_t exit_length;
  pkt_len_t r_length;
  pkt_len_t esp_length;
  logic [GROWTH_W-1:0] esp_growth;
  logic [JOB_COUNT_W-1:0] job_backlog;
  logic job_room;

  // Answers return in request order, one per pre-checked packet
  assign result_in  = '{check_seq: seq.resp_check_seq, replay: seq.resp_replay};
  assign result_pop = r_fire && r_check.precheck;

  mcx_fifo #(
      .WIDTH($bits(precheck_result_t)),
      .DEPTH(PRECHECK_DEPTH)
  ) u_result_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq.resp_valid),
      .in_ready (result_in_ready),
      .in_data  (result_in),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .out_data (result_head),
      .count    (result_count)
  );

  // -----------------------------------------------------------------------------------------
  // Sequence and lifetime reads, then every drop check before any state changes

  // Read for the packet entering the decision stage, or again for one that waits there
  assign r_enter = check_valid && (!r_valid || r_fire);
  assign check_ready = r_enter;
  assign request_from_r = r_valid && !r_fire;
  assign request_check = request_from_r ? r_check : check_head;

  // Outbound reads own the port, and a pre-check issues in any other cycle. A packet that fails
  // its context checks reads nothing, because a read near the lease end starts a renewal, and the
  // slot may hold another tenant's SA or an inbound one.
  assign outbound_read = (request_from_r || r_enter) && request_check.apply &&
      request_check.desc.pkt.dir == DIR_OUT && !request_check.owner_fail &&
      !request_check.invalid_fail && !request_check.transport_default;
  assign seq.req_valid = outbound_read || precheck_valid;
  assign seq.req_dir = outbound_read ? DIR_OUT : DIR_IN;
  assign seq.req_slot = outbound_read ? request_check.desc.slot : precheck_head.slot;
  assign seq.req_esn = outbound_read ? request_check.cfg.esn : precheck_head.esn;
  assign seq.req_window = outbound_read ? request_check.cfg.window : precheck_head.window;
  assign seq.req_seq_low = outbound_read ? request_check.desc.seq_low : precheck_head.seq_low;
  assign precheck_issue = precheck_valid && !outbound_read && seq.req_ready;

  assign life.req_valid = (request_from_r || r_enter) && request_check.apply;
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

    // Expiry raised outside dispatch is never in the forwarded counts
    count_now.hard_expired = count_now.hard_expired || life.resp_count.hard_expired;
  end

  assign r_length = r_check.desc.pkt.length;
  assign outbound = r_check.desc.pkt.dir == DIR_OUT;
  assign expired = count_now.hard_expired;
  assign replay = r_check.precheck && result_head.replay;
  assign overflow = outbound && (r_check.cfg.esn ? seq_now == '0 : seq_now[SEQ_W-1:32] != '0);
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

  // Tenant default of a transport frame that cannot be protected
  assign default_drop = r_check.desc.tenant_default != DEFAULT_BYPASS &&
      r_check.desc.tenant_default != DEFAULT_EXCEPTION;
  assign default_host = r_check.transport_default &&
      r_check.desc.tenant_default == DEFAULT_EXCEPTION;

  // Drop reasons in the order of the specification. The reasons of the check entry are settled
  // apart from those of the reads, so that the late reasons pass a single mux.
  always_comb begin
    early_stop   = 1'b1;
    early_reason = DROP_NONE;
    if (r_check.flushed) begin
      early_reason = DROP_FLUSHED;
    end else if (!r_check.apply) begin
      early_reason = r_check.desc.action == ACTION_DROP ? r_check.desc.drop_reason : DROP_NONE;
    end else if (r_check.owner_fail) begin
      early_reason = DROP_OWNERSHIP;
    end else if (r_check.transport_default) begin
      early_reason = default_drop ? DROP_DEFAULT : DROP_NONE;
    end else if (r_check.dst_fail) begin
      early_reason = DROP_DST_MISMATCH;
    end else if (r_check.invalid_fail) begin
      early_reason = DROP_SA_INVALID;
    end else begin
      early_stop = 1'b0;
    end
  end

  always_comb begin
    late_reason = DROP_NONE;
    if (expired) begin
      late_reason = DROP_HARD_LIFE;
    end else if (replay) begin
      late_reason = DROP_REPLAY;
    end else if (overflow) begin
      late_reason = DROP_SEQ_OVERFLOW;
    end else if (hard_hit) begin
      late_reason = DROP_HARD_LIFE;
    end
  end

  assign reason = early_stop ? early_reason : late_reason;
  assign protect = !early_stop && late_reason == DROP_NONE;

  // A packet at its lease end parks beside its queue, and every later packet of its SA follows it
  // until the hold gives them back. It waits in the stage only when every hold is taken.
  assign out_apply = r_check.apply && outbound && !r_check.flushed;
  assign lease_end_hit = out_apply && protect && seq_now == seq.resp_lease_end;
  assign park = out_apply && (park_parking || (lease_end_hit && (park_held || park_room)));
  assign lease_wait = lease_end_hit && !park_held && !park_room;

  // Open a hold early while a renewal is open and the packets behind could use up the lease, so
  // later arrivals of the SA wait in the hold rather than pass through the stage
  mcx_dispatch_lease_near u_lease_near (
      .lease_end(seq.resp_lease_end),
      .seq_now  (seq_now),
      .near     (lease_near)
  );

  assign lease_arm = out_apply && protect && seq.resp_lease_pending &&
      seq.resp_lease_end != '0 && lease_near;

  assign decided_open = r_fire && !park_held && (park || lease_arm);
  assign decided_park = r_fire && park;
  assign decided_pending = seq.resp_lease_pending;
  assign decided_page = r_check.desc.pkt.head;
  assign decided_length = r_length;
  assign decided_slot = r_check.desc.slot;
  assign decided_tenant = r_check.desc.pkt.tenant;

  // A pre-checked packet waits for its answer, and a packet with keys for room in the backlog
  assign r_ready = (!r_check.precheck || result_valid) && (!r_check.apply || job_room);
  assign r_fire = r_valid && r_ready && !lease_wait && (!h_valid || h_fire);

  // Outbound state written by this decision
  always_comb begin
    r_record = '0;
    r_record.slot = r_check.desc.slot;
    r_record.tenant = r_check.desc.pkt.tenant;
    r_record.sa = r_check.desc.pkt.sa;
    r_record.next_seq = seq_now + 1'b1;
    r_record.count = count_now;
    if (r_check.apply && outbound && !park) begin
      if (protect) begin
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
  assign life.write_tenant = record_1.tenant;
  assign life.write_sa = record_1.sa;

  // ESP output length of an outbound packet: the outer header grows the frame, and the payload
  // with its padding, pad length and next header fills whole words before the ICV
  always_comb begin
    logic [GROWTH_W-1:0] growth;
    logic [1:0] payload_low;
    logic [1:0] pad;
    growth = GROWTH_W'(ESP_HDR_BYTES + IV_BYTES + ESP_TRAILER_BYTES + ICV_BYTES);
    case (r_check.cfg.mode)
      MODE_TUNNEL4: growth = growth + GROWTH_W'(Ipv4HeaderBytes);
      MODE_TUNNEL6: growth = growth + GROWTH_W'(Ipv6HeaderBytes);
      default: ;
    endcase
    if (r_check.cfg.natt) begin
      growth = growth + GROWTH_W'(UDP_HDR_BYTES);
    end
    if (r_check.cfg.mode == MODE_TRANSPORT) begin
      payload_low = r_length[1:0] - r_check.desc.insert_offset[1:0];
    end else begin
      payload_low = r_length[1:0] - r_check.desc.l3_offset[1:0];
    end
    pad = 2'd2 - payload_low;
    esp_growth = growth + GROWTH_W'(pad);
    esp_length = r_length + pkt_len_t'(esp_growth);
  end

  // Report the growth so DRR charges the bytes that leave
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      growth_valid <= 1'b0;
      growth_queue <= '0;
      growth_bytes <= '0;
    end else begin
      growth_valid <= r_fire && r_hand.to_lane && outbound;
      growth_queue <= queue_t'(queue_list(r_check.desc.pkt.tenant, DIR_OUT));
      growth_bytes <= esp_growth;
    end
  end

  // A frame under the transport default leaves unchanged with its Ethernet padding. Its length
  // stays the cut one that the scheduler charged, so that egress returns the same bytes.
  assign exit_length = r_check.transport_default ? r_check.desc.frame_length : r_length;

  // Tag and job fields of the decided packet
  always_comb begin
    r_hand = '0;
    r_hand.chain_is_sa = r_check.apply || r_check.flush_pinned;
    r_hand.slot = r_check.desc.slot;
    r_hand.tenant = r_check.desc.pkt.tenant;
    r_hand.dir = r_check.desc.pkt.dir;
    r_hand.sa = r_check.desc.pkt.sa;
    r_hand.sa_valid = r_check.desc.pkt.sa_valid;
    r_hand.version = r_check.desc.version;
    r_hand.host_status = r_check.transport_default ? HOST_STATUS_EXC_OUTBOUND :
        r_check.desc.host_status;
    r_hand.drop_reason = park ? DROP_NONE : reason;
    r_hand.to_lane = protect && !park;
    r_hand.parked = park;
    r_hand.keys_held = r_check.apply;
    r_hand.head = r_check.desc.pkt.head;
    r_hand.tail = r_check.desc.pkt.tail;
    r_hand.pages = r_check.desc.pkt.pages;
    r_hand.length = r_length;
    r_hand.window = r_check.cfg.window;
    r_hand.flushed = r_check.flushed;
    r_hand.flush_pending = r_check.flush_pending;

    // Inbound lanes report their own output length at done
    r_hand.out_length = exit_length;
    if (protect && outbound && !park) begin
      r_hand.out_length = esp_length;
    end

    if (reason != DROP_NONE || park) begin
      r_hand.dest = DEST_NONE;
    end else if (r_check.desc.action == ACTION_EXCEPTION || !outbound || default_host) begin
      r_hand.dest = DEST_HOST;
    end else begin
      r_hand.dest = DEST_NET;
    end

    // Outbound IPv6 with UDP encapsulation never cuts through
    if (outbound) begin
      r_hand.seq = r_check.apply ? seq_now : '0;
      r_hand.cut_through_ok = !(r_check.cfg.natt && (r_check.cfg.mode == MODE_TUNNEL6 ||
          (r_check.cfg.mode == MODE_TRANSPORT && r_check.desc.l3 == L3_IPV6)));
    end else begin
      r_hand.seq = r_check.precheck ? result_head.check_seq : '0;
    end
  end

  // Room for the keys and template of every decided packet until its lane takes the job
  assign job_room = job_backlog < JOB_COUNT_W'(JOB_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_backlog <= '0;
    end else begin
      job_backlog <= job_backlog + JOB_COUNT_W'(r_fire && r_hand.keys_held) - JOB_COUNT_W'(key_pop);
    end
  end

endmodule
