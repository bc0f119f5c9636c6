// Commit tag and lane of each decided packet, in order
module mcx_dispatch_handoff
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decided packet
    input logic  r_fire,
    input hand_t r_hand,

    // Heads of the template and key queues
    input logic template_valid,
    input logic key_valid,

    // Lane state
    input logic [LANES-1:0]      lane_ready,
    input logic [LANES-1:0][7:0] lane_blocks,

    mcx_tag_if.source tag,

    // Packet holding the tag stage
    output logic  h_valid,
    output logic  h_fire,
    output hand_t h_hand,
    output logic  h_lane_valid,

    // Job at the head, and its start on its lane
    output logic       j_ready,
    output logic       j_fire,
    output job_entry_t job_head
);

  logic h_go;
  lane_t h_lane;
  logic least_found;
  lane_t least_lane;
  logic [LANES-1:0][PKT_LEN_W-1:0] lane_queued;
  logic [LANES-1:0][PKT_LEN_W-1:0] pending_blocks;
  logic [LANES-1:0][PKT_LEN_W-1:0] handed_blocks;
  logic [PKT_LEN_W-1:0] h_blocks;
  logic job_push;
  logic job_in_ready;
  job_entry_t job_in;
  logic job_valid;
  logic [2**LANE_W-1:0] ready_by_lane;
  // The decision stage keeps room in the job queue
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  // verilator lint_on UNUSEDSIGNAL

  // Jobs given a lane but not yet counted by it count as queued there
  assign h_blocks = PKT_LEN_W'(((PKT_LEN_W + 1)'(h_hand.length) + (PKT_LEN_W + 1)'(15)) >> 4);

  for (genvar l = 0; l < LANES; l++) begin : g_lane_state
    assign lane_queued[l] = PKT_LEN_W'(lane_blocks[l]) + pending_blocks[l] +
        (h_valid && h_hand.to_lane && h_lane_valid && h_lane == LANE_W'(l) ? h_blocks : '0);

    // A lane counts a job only when its input register passes the job on, which is the next cycle
    // in which the lane is ready again. Keep the job pending until then, or a second job sees the
    // lane empty and is sent to it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_blocks[l] <= '0;
        handed_blocks[l]  <= '0;
      end else begin
        pending_blocks[l] <= pending_blocks[l] +
            (job_push && h_lane == LANE_W'(l) ? h_blocks : '0) -
            (lane_ready[l] ? handed_blocks[l] : '0);
        if (j_fire && job_head.lane == LANE_W'(l)) begin
          handed_blocks[l] <= job_head.blocks;
        end else if (lane_ready[l]) begin
          handed_blocks[l] <= '0;
        end
      end
    end
  end

  // Least loaded lane under its limit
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

  // A parked packet takes no tag, and it frees its keys as a dropped packet does
  assign h_fire = h_valid && h_go && (tag.ready || h_hand.parked);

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

  assign tag.valid = h_valid && h_go && !h_hand.parked;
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

  // Lane jobs in order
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

  // Lane numbers past the last lane read as not ready, so the index never leaves the vector
  assign ready_by_lane = (2 ** LANE_W)'(lane_ready);
  assign j_ready = job_valid && template_valid && key_valid;
  assign j_fire = j_ready && ready_by_lane[job_head.lane];

endmodule
