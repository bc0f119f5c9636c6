// Poly1305 with four interleaved accumulators

module mcx_poly1305
  import mcx_pkg::*;
  import mcx_poly_pkg::*;
#(
    parameter int unsigned BLOCK_COUNT_W = PKT_LEN_W - 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       key_valid,
    output logic                       key_ready,
    input  logic   [            255:0] key,
    input  logic   [BLOCK_COUNT_W-1:0] key_blocks,
    input  logic                       msg_valid,
    output logic                       msg_ready,
    input  block_t                     msg_block,
    input  logic                       msg_last,
    output logic                       tag_valid,
    input  logic                       tag_ready,
    output block_t                     tag
);

  localparam int unsigned SETS = 3;
  localparam int unsigned ACCUMULATORS = 4;
  localparam int unsigned GROUP_W = $clog2(ACCUMULATORS);
  localparam int unsigned POWER_W = $clog2(POLY_POWERS);
  localparam int unsigned SUM_W = POLY_REDUCED_W + 2;
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned OWED_W = $clog2(TAG_DEPTH + 1);

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic               final_power;
    logic               last;
  } block_tag_t;

  // Power sets
  logic [SETS-1:0][POLY_POWERS-1:0] set_present;
  poly_reduced_t [SETS-1:0][POLY_POWERS-1:0] set_powers;
  logic [SETS-1:0][POLY_BLOCK_W-1:0] set_s;
  logic [SETS-1:0][BLOCK_COUNT_W-1:0] set_blocks;

  // Stream order
  logic [SETS-1:0] hash_select_q;
  logic [BLOCK_COUNT_W-1:0] job_blocks;
  logic [POLY_POWERS-1:0] job_present;
  poly_reduced_t [POLY_POWERS-1:0] job_powers;
  logic [POLY_BLOCK_W-1:0] job_s;
  logic first_q;
  logic [BLOCK_COUNT_W-1:0] remaining_q;
  logic [GROUP_W:0] order_q;
  logic fresh_q;
  logic [GROUP_W-1:0] group_q;
  logic [OWED_W-1:0] owed_q;
  logic [BLOCK_COUNT_W-1:0] remaining;
  logic [POWER_W-1:0] power;
  logic block_room;
  logic msg_accept;
  logic tag_pop;

  // Block stage
  logic block_valid_q;
  block_tag_t block_tag_q;
  poly_operand_t block_q;
  poly_operand_t block_sum_q;
  logic block_bypass_q;
  poly_operand_t limbs;
  poly_reduced_t start;
  poly_operand_t start_sum;
  poly_operand_t bypass_sum;
  logic [ACCUMULATORS-1:0] group_select_q;
  logic [ACCUMULATORS-1:0] product_groups_q;
  logic start_product;
  poly_reduced_t block_power_q;
  logic [POLY_BLOCK_W-1:0] block_s_q;
  logic [POLY_BLOCK_W-1:0] message;
  poly_operand_t operand_a;
  poly_reduced_t operand_b;
  poly_times5_t operand_b_times5;

  // Multiplier and accumulators
  logic [POLY_MUL_LATENCY-1:0] tag_valid_q;
  block_tag_t [POLY_MUL_LATENCY-1:0] tag_q;
  logic [POLY_MUL_LATENCY-1:0][POLY_BLOCK_W-1:0] s_q;
  poly_reduced_t product;
  logic product_valid;
  block_tag_t product_tag;
  poly_reduced_t [ACCUMULATORS-1:0] accumulator_q;

  // Collector and tags
  logic [POLY_LIMBS-1:0][SUM_W-1:0] collector_q;
  logic [POLY_LIMBS-1:0][SUM_W-1:0] collected;
  logic sum_valid;
  logic tag_waiting;
  logic final_valid;
  block_t final_tag;
  logic tag_hold;
  block_t queued_tag;
  // verilator lint_off UNUSEDSIGNAL
  logic tag_space;
  logic [OWED_W-1:0] tag_count;
  // verilator lint_on UNUSEDSIGNAL

  mcx_poly_pow #(
      .BLOCK_COUNT_W(BLOCK_COUNT_W),
      .SETS         (SETS)
  ) u_pow (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_valid    (key_valid),
      .key_ready    (key_ready),
      .key          (key),
      .key_blocks   (key_blocks),
      .release_valid(msg_accept && msg_last),
      .set_present  (set_present),
      .set_powers   (set_powers),
      .set_s        (set_s),
      .set_blocks   (set_blocks)
  );

  // Set of the job being hashed
  always_comb begin
    job_blocks  = '0;
    job_present = '0;
    job_powers  = '0;
    job_s       = '0;
    for (int set = 0; set < SETS; set++) begin
      if (hash_select_q[set]) begin
        job_blocks  = set_blocks[set];
        job_present = set_present[set];
        job_powers  = set_powers[set];
        job_s       = set_s[set];
      end
    end
  end

  // Take a block once the power it needs is in its set and its tag has room. Blocks use r^4
  // until the last four of the job, which use r^4 down to r^1.
  assign remaining = first_q ? job_blocks : remaining_q;
  assign power = int'(remaining) >= POLY_POWERS ? POWER_W'(POLY_POWERS - 1) :
      POWER_W'(remaining - 1'b1);
  assign block_room = job_present[power] && int'(owed_q) < TAG_DEPTH;
  assign msg_ready = rst_n && block_room;

  // Control state takes its reset ahead of a handshake, so the reset need not gate the accept
  assign msg_accept = msg_valid && block_room;
  assign tag_valid = rst_n && (tag_waiting || final_valid);
  assign tag_pop = tag_valid && tag_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_select_q <= SETS'(1);
      first_q <= 1'b1;
      remaining_q <= '0;
      order_q <= '0;
      fresh_q <= 1'b1;
      group_q <= '0;
      group_select_q <= ACCUMULATORS'(1);
    end else if (msg_accept) begin
      if (msg_last) hash_select_q <= {hash_select_q[SETS-2:0], hash_select_q[SETS-1]};
      first_q <= msg_last;
      remaining_q <= remaining - 1'b1;
      order_q <= msg_last ? '0 : int'(order_q) < ACCUMULATORS ? order_q + 1'b1 : order_q;
      fresh_q <= msg_last || int'(order_q) + 1 < ACCUMULATORS;
      group_q <= group_q + 1'b1;
      group_select_q <= {group_select_q[ACCUMULATORS-2:0], group_select_q[ACCUMULATORS-1]};
    end
  end

  // Tags owed, counted from the last block to the tag handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(msg_accept && msg_last) - OWED_W'(tag_pop);
    end
  end

  assign message = poly_little_endian(msg_block);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_valid_q <= 1'b0;
    end else begin
      block_valid_q <= msg_accept;
    end
  end

  // Split the block into limbs with its 2^128 bit
  for (genvar k = 0; k < POLY_LIMBS - 1; k++) begin : g_limb
    assign limbs[k] = POLY_OPERAND_W'(message[POLY_LIMB_W*k+:POLY_LIMB_W]);
  end
  assign limbs[POLY_LIMBS-1] = POLY_OPERAND_W'({
    1'b1, message[POLY_BLOCK_W-1:POLY_LIMB_W*(POLY_LIMBS-1)]
  });

  // Start every group of a job from zero. Add the block to its accumulator as it is taken, unless
  // the product of its group leaves the multiplier in the next cycle, which the loop then adds
  // itself. This keeps the select and the accumulator read off the loop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_groups_q <= '0;
    end else begin
      product_groups_q <= tag_valid_q[POLY_MUL_LATENCY-2] ?
          ACCUMULATORS'(1) << tag_q[POLY_MUL_LATENCY-2].group : '0;
    end
  end

  assign start_product = !fresh_q && (product_groups_q & group_select_q) != '0;

  always_comb begin
    start = start_product ? product : '0;
    for (int group = 0; group < ACCUMULATORS; group++) begin
      if (!fresh_q && !start_product && group_select_q[group]) start = accumulator_q[group];
    end
  end

  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_start
    mcx_poly_add #(
        .WIDTH(POLY_OPERAND_W)
    ) u_add (
        .a  (POLY_OPERAND_W'(start[k])),
        .b  (limbs[k]),
        .sum(start_sum[k])
    );
  end

  // Load the block stage in every cycle, without an enable from the handshake, because only a
  // taken block is marked valid
  always_ff @(posedge clk) begin
    block_q <= limbs;
    block_sum_q <= start_sum;
    block_bypass_q <= !fresh_q && tag_valid_q[POLY_MUL_LATENCY-2] &&
        tag_q[POLY_MUL_LATENCY-2].group == group_q;
    block_tag_q.group <= group_q;
    block_tag_q.final_power <= int'(remaining) <= POLY_POWERS;
    block_tag_q.last <= msg_last;
    block_power_q <= job_powers[power];
    block_s_q <= job_s;
  end

  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_bypass
    mcx_poly_add #(
        .WIDTH(POLY_OPERAND_W)
    ) u_add (
        .a  (POLY_OPERAND_W'(product[k])),
        .b  (block_q[k]),
        .sum(bypass_sum[k])
    );
  end

  assign operand_a = block_bypass_q ? bypass_sum : block_sum_q;

  assign operand_b = block_power_q;

  mcx_poly_times5 u_times5 (
      .value (block_power_q),
      .times5(operand_b_times5)
  );

  mcx_poly_mul u_multiply (
      .clk             (clk),
      .operand_a       (operand_a),
      .operand_b       (operand_b),
      .operand_b_times5(operand_b_times5),
      .product         (product)
  );

  // Block tags and s of the job beside the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[POLY_MUL_LATENCY-2:0], block_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[POLY_MUL_LATENCY-2:0], block_tag_q};
    s_q   <= {s_q[POLY_MUL_LATENCY-2:0], block_s_q};
  end

  assign product_valid = tag_valid_q[POLY_MUL_LATENCY-1];
  assign product_tag   = tag_q[POLY_MUL_LATENCY-1];

  always_ff @(posedge clk) begin
    if (product_valid) begin
      accumulator_q[product_tag.group] <= product;
    end
  end

  // Sum the final product of every group of a job
  assign sum_valid = product_valid && product_tag.final_power;

  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_collect
    mcx_poly_add #(
        .WIDTH(SUM_W)
    ) u_add (
        .a  (collector_q[k]),
        .b  (SUM_W'(product[k])),
        .sum(collected[k])
    );
  end

  // Clear the collector behind every job, so the add needs no select
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collector_q <= '0;
    end else if (sum_valid) begin
      collector_q <= product_tag.last ? '0 : collected;
    end
  end

  mcx_poly_final #(
      .SUM_W(SUM_W)
  ) u_final (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid && product_tag.last),
      .in_sum   (collected),
      .in_s     (s_q[POLY_MUL_LATENCY-1]),
      .tag_valid(final_valid),
      .tag      (final_tag)
  );

  // Tags wait here for the sink, which the owed count keeps from overflowing. A tag passes by
  // the FIFO when it is empty and the sink takes the tag at once, which saves the job a cycle.
  assign tag_hold = final_valid && (tag_waiting || !tag_ready);
  assign tag = tag_waiting ? queued_tag : final_tag;

  mcx_fifo #(
      .WIDTH(POLY_BLOCK_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_hold),
      .in_ready (tag_space),
      .in_data  (final_tag),
      .out_valid(tag_waiting),
      .out_ready(tag_ready),
      .out_data (queued_tag),
      .count    (tag_count)
  );

endmodule
