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

    // Lease-end hold of the packet in the decision stage, and the packet leaving it
    input  logic     park_room,
    input  logic     park_held,
    input  logic     park_parking,
    output logic     decided_valid,
    output logic     decided_open,
    output logic     decided_park,
    output logic     decided_pending,
    output page_t    decided_page,
    output pkt_len_t decided_length,
    output slot_t    decided_slot,
    output tenant_t  decided_tenant,

    // Packets picked and not yet past the check queue
    output logic pipeline_busy,

    mcx_ctx_rd_if.client       ctx,
    mcx_seq_dispatch_if.client seq,
    mcx_life_if.client         life,
    mcx_tag_if.source          tag,
    mcx_lane_job_if.source     lane[LANES]
);

  // Context read
  logic s4_valid;
  // The check queue does not store the destination address (see below)
  // verilator lint_off UNUSEDSIGNAL
  check_t s4_check;
  // verilator lint_on UNUSEDSIGNAL
  key_material_t s4_keys;

  // Check queue and credits
  logic [CREDIT_W-1:0] credits_used;
  logic precheck_push;
  precheck_req_t precheck_in;
  logic check_valid;
  logic check_ready;
  check_t check_head;

  // The destination address of a packet is checked before the check queue and
  // read nowhere after it, so the queue holds every bit of an entry but the
  // address, which leaves the queue as zero
  localparam int unsigned CheckW = $bits(check_t);
  localparam int unsigned AddrW = $bits(ip_addr_t);
  localparam int unsigned AddrLsb = CheckW - $bits(
      pkt_desc_t
  ) + $bits(
      s4_check.desc.dscp
  ) + $bits(
      s4_check.desc.ecn
  ) + $bits(
      s4_check.desc.ttl
  );
  localparam int unsigned QueuedW = CheckW - AddrW;
  logic [QueuedW-1:0] check_in_bits;
  logic [QueuedW-1:0] check_out_bits;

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

  // Tag and lane handoff. The tag stage drives the tag itself, and checkers read its lane state.
  logic h_valid;
  logic h_fire;
  // verilator lint_off UNUSEDSIGNAL
  hand_t h_hand;
  logic h_lane_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANES-1:0] lane_ready;
  logic [LANES-1:0][7:0] lane_blocks;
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

  // Job at the head, whose page only its checker reads
  // verilator lint_off UNUSEDSIGNAL
  job_entry_t job_head;
  // verilator lint_on UNUSEDSIGNAL
  logic j_ready;
  logic j_fire;
  logic [KEY_SLOT_W-1:0] key_slot[LANES];

  // -----------------------------------------------------------------------------------------
  // Context read and the checks that need only the context

  mcx_dispatch_ctx u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_valid   (pick_valid),
      .pick_flush   (pick_flush),
      .pick_pending (pick_pending),
      .read_desc    (read_desc),
      .ctx          (ctx),
      .s4_valid     (s4_valid),
      .s4_check     (s4_check),
      .s4_keys      (s4_keys),
      .precheck_push(precheck_push),
      .precheck_in  (precheck_in)
  );

  // Credits cover every packet from the pick to the check queue output
  assign pick_ready = credits_used < CREDIT_W'(CHECK_DEPTH);
  assign pipeline_busy = credits_used != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      credits_used <= credits_used + CREDIT_W'(pick_valid) - CREDIT_W'(check_valid && check_ready);
    end
  end

  assign check_in_bits = {s4_check[CheckW-1:AddrLsb+AddrW], s4_check[AddrLsb-1:0]};

  mcx_fifo_ram #(
      .WIDTH (QueuedW),
      .DEPTH (CHECK_DEPTH),
      .BYPASS(1'b1)
  ) u_check_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_valid),
      .in_ready (check_in_ready),
      .in_data  (check_in_bits),
      .out_valid(check_valid),
      .out_ready(check_ready),
      .out_data (check_out_bits),
      .count    (check_count)
  );

  assign check_head = {check_out_bits[QueuedW-1:AddrLsb], AddrW'(0), check_out_bits[AddrLsb-1:0]};

  // Keys wait in RAM until their lane takes the job
  mcx_fifo_ram #(
      .WIDTH($bits(key_material_t)),
      .DEPTH(KEY_DEPTH)
  ) u_key_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_valid && s4_check.apply),
      .in_ready (key_in_ready),
      .in_data  (s4_keys),
      .out_valid(key_valid),
      .out_ready(key_ready),
      .out_data (key_head),
      .count    (key_count)
  );

  assign key_ready = key_pop;

  // Pre-check requests in packet order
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
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid    (check_valid),
      .check_ready    (check_ready),
      .check_head     (check_head),
      .precheck_valid (precheck_valid),
      .precheck_issue (precheck_issue),
      .precheck_head  (precheck_head),
      .h_valid        (h_valid),
      .h_fire         (h_fire),
      .key_pop        (key_pop),
      .r_fire         (r_fire),
      .r_check        (r_check),
      .r_hand         (r_hand),
      .growth_valid   (growth_valid),
      .growth_queue   (growth_queue),
      .growth_bytes   (growth_bytes),
      .park_room      (park_room),
      .park_held      (park_held),
      .park_parking   (park_parking),
      .decided_open   (decided_open),
      .decided_park   (decided_park),
      .decided_pending(decided_pending),
      .decided_page   (decided_page),
      .decided_length (decided_length),
      .decided_slot   (decided_slot),
      .decided_tenant (decided_tenant),
      .seq            (seq),
      .life           (life)
  );

  assign decided_valid = r_fire;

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

  for (genvar l = 0; l < LANES; l++) begin : g_lane_state
    assign lane_ready[l]  = lane[l].ready;
    assign lane_blocks[l] = lane[l].queued_blocks;
  end

  mcx_dispatch_handoff u_handoff (
      .clk           (clk),
      .rst_n         (rst_n),
      .r_fire        (r_fire),
      .r_hand        (r_hand),
      .template_valid(template_valid),
      .key_valid     (key_valid),
      .lane_ready    (lane_ready),
      .lane_blocks   (lane_blocks),
      .tag           (tag),
      .h_valid       (h_valid),
      .h_fire        (h_fire),
      .h_hand        (h_hand),
      .h_lane_valid  (h_lane_valid),
      .j_ready       (j_ready),
      .j_fire        (j_fire),
      .job_head      (job_head)
  );

  assign flushed_valid = h_fire && h_hand.flushed;
  assign flushed_pending = h_hand.flush_pending;
  assign flushed_dir = h_hand.dir;
  assign flushed_length = h_hand.length;

  // -----------------------------------------------------------------------------------------
  // Lane job, with its template and keys at the heads of their queues

  assign key_pop = j_fire || (h_fire && h_hand.keys_held && !h_hand.to_lane);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        key_slot[l] <= '0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (j_fire && job_head.lane == LANE_W'(l)) begin
          key_slot[l] <= key_slot[l] + 1'b1;
        end
      end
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
