// GHASH stream around its multipliers

module mcx_ghash_stream #(
    parameter int unsigned KEY_SLOTS = 4,
    parameter int unsigned SLOT_W = $clog2(KEY_SLOTS),
    parameter int unsigned H_POWERS = 4,
    parameter int unsigned JOB_W = 5,
    parameter int unsigned BLOCK_COUNT_W = 11,
    parameter int unsigned AUTH_BYTES_W = 15,
    parameter int unsigned CIPHER_BYTES_W = 14
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           in_valid,
    input  logic                                           in_empty,
    input  logic                                           in_first,
    input  logic                                           in_last,
    input  logic [             127:0]                      in_block,
    input  logic [               4:0]                      in_bytes,
    input  logic [             127:0]                      job_aad,
    input  logic [               4:0]                      job_shift,
    input  logic [ BLOCK_COUNT_W-1:0]                      job_main_blocks,
    input  logic [  AUTH_BYTES_W-1:0]                      job_auth_bytes,
    input  logic [CIPHER_BYTES_W-1:0]                      job_cipher_bytes,
    input  logic [        SLOT_W-1:0]                      job_slot,
    input  logic [         JOB_W-1:0]                      job_index,
    input  logic [     KEY_SLOTS-1:0][H_POWERS-1:0][127:0] slot_h_powers,
    output logic                                           hash_valid,
    output logic [         JOB_W-1:0]                      hash_job,
    output logic [             127:0]                      multiply_a,
    output logic [             127:0]                      multiply_b,
    input  logic [             127:0]                      product,
    output logic [             127:0]                      tail_block,
    output logic [             127:0]                      tail_h2,
    output logic [             127:0]                      tail_length,
    output logic [             127:0]                      tail_h1,
    input  logic [             127:0]                      tail_block_product,
    input  logic [             127:0]                      tail_length_product,
    output logic [             127:0]                      hash_value
);

  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned ACCUMULATORS = 4;
  localparam int unsigned GROUP_W = $clog2(ACCUMULATORS);
  localparam int unsigned POWER_W = $clog2(H_POWERS);
  localparam int unsigned LENGTH_FIELD_W = 64;

  typedef struct packed {
    logic [BLOCK_W-1:0]        block;
    logic [AUTH_BYTES_W-1:0]   auth_bytes;
    logic [CIPHER_BYTES_W-1:0] cipher_bytes;
    logic [SLOT_W-1:0]         slot;
    logic [JOB_W-1:0]          job;
  } job_end_t;

  typedef struct packed {
    logic               final_power;
    logic [GROUP_W-1:0] group;
  } main_tag_t;

  // Formatter state
  logic [BLOCK_W-1:0] carry_q;
  logic [BLOCK_COUNT_W-1:0] remaining_q;
  logic [GROUP_W:0] order_q;
  logic [GROUP_W-1:0] group_q;

  logic [BLOCK_W-1:0] previous;
  logic [BLOCK_W-1:0] merged;
  logic [BLOCK_W-1:0] carry_next;
  logic extra;
  logic [BLOCK_COUNT_W-1:0] remaining;
  logic [GROUP_W:0] order;
  logic main_valid;

  // Operand stage
  logic [BLOCK_W-1:0] operand_block_q;
  logic operand_fresh_q;
  logic [POWER_W-1:0] operand_power_q;
  logic operand_main_valid_q;
  logic operand_end_valid_q;
  main_tag_t operand_tag_q;
  job_end_t operand_end_q;

  // Main multiplier
  logic [ACCUMULATORS-1:0][BLOCK_W-1:0] accumulator_q;
  logic [2:0] main_valid_q;
  logic [2:0] end_valid_q;
  main_tag_t [2:0] main_tag_q;
  job_end_t [2:0] end_q;
  logic product_main_valid;
  logic product_end_valid;
  main_tag_t product_tag;
  job_end_t product_end;

  // Collector and tail
  logic [BLOCK_W-1:0] collector_q;
  logic [BLOCK_W-1:0] collected;
  logic tail_valid_q;
  logic tail_stage_valid_q;
  logic [JOB_W-1:0] tail_job_q;
  logic [JOB_W-1:0] tail_stage_job_q;

  // Realign the stream behind the AAD. A shift of 16 bytes delays GCM text by one block behind its
  // padded AAD block, a shift of the AAD length packs GMAC data right after it.
  assign previous = in_first ? job_aad : carry_q;
  assign merged = previous | (in_block >> (8 * job_shift));
  assign carry_next = in_block << (8 * (BLOCK_BYTES - int'(job_shift)));
  assign extra = 6'(job_shift) + 6'(in_bytes) > 6'(BLOCK_BYTES);

  // Hold the last block of every job back for the tail, so a job never costs the stream a cycle
  assign main_valid = in_valid && !in_empty && !(in_last && !extra);
  assign remaining = in_first ? job_main_blocks : remaining_q;
  assign order = in_first ? '0 : order_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q <= '0;
      order_q <= '0;
      group_q <= '0;
    end else if (in_valid && !in_empty) begin
      remaining_q <= remaining - BLOCK_COUNT_W'(main_valid);
      order_q <= (main_valid && int'(order) < ACCUMULATORS) ? order + 1'b1 : order;
      group_q <= group_q + GROUP_W'(main_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_empty) begin
      carry_q <= carry_next;
    end
  end

  // Use H^4 until the last four blocks, then H^4 down to H^1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_main_valid_q <= 1'b0;
      operand_end_valid_q  <= 1'b0;
    end else begin
      operand_main_valid_q <= main_valid;
      operand_end_valid_q  <= in_valid && (in_empty || in_last);
    end
  end

  always_ff @(posedge clk) begin
    if (main_valid) begin
      operand_block_q <= merged;
      operand_fresh_q <= int'(order) < ACCUMULATORS;
      operand_power_q <= int'(remaining) >= H_POWERS ? POWER_W'(H_POWERS - 1) :
          POWER_W'(remaining - 1'b1);
      operand_tag_q.final_power <= int'(remaining) <= H_POWERS;
      operand_tag_q.group <= group_q;
    end
    if (in_valid) begin
      operand_end_q.slot <= job_slot;
      operand_end_q.block <= in_empty ? job_aad : (extra ? carry_next : merged);
      operand_end_q.auth_bytes <= job_auth_bytes;
      operand_end_q.cipher_bytes <= job_cipher_bytes;
      operand_end_q.job <= job_index;
    end
  end

  // Start every job's accumulators from zero
  always_ff @(posedge clk) begin
    multiply_a <= operand_block_q ^ (operand_fresh_q ? '0 : accumulator_q[operand_tag_q.group]);
    multiply_b <= slot_h_powers[operand_end_q.slot][operand_power_q];
  end

  // Carry the block tags alongside the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid_q <= '0;
      end_valid_q  <= '0;
    end else begin
      main_valid_q <= {main_valid_q[1:0], operand_main_valid_q};
      end_valid_q  <= {end_valid_q[1:0], operand_end_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    main_tag_q <= {main_tag_q[1:0], operand_tag_q};
    end_q <= {end_q[1:0], operand_end_q};
  end

  assign product_main_valid = main_valid_q[2];
  assign product_end_valid = end_valid_q[2];
  assign product_tag = main_tag_q[2];
  assign product_end = end_q[2];

  // The next block of a group arrives four blocks later, when its product is already back here
  always_ff @(posedge clk) begin
    if (product_main_valid) begin
      accumulator_q[product_tag.group] <= product;
    end
  end

  // Sum the final products of each job
  assign collected = collector_q ^ ((product_main_valid && product_tag.final_power) ? product : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collector_q <= '0;
    end else if (product_end_valid) begin
      collector_q <= '0;
    end else begin
      collector_q <= collected;
    end
  end

  // Fold in the held-back block with H^2 and the length block with H
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_q <= 1'b0;
      tail_stage_valid_q <= 1'b0;
      hash_valid <= 1'b0;
    end else begin
      tail_valid_q <= product_end_valid;
      tail_stage_valid_q <= tail_valid_q;
      hash_valid <= tail_stage_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (product_end_valid) begin
      tail_block <= collected ^ product_end.block;
      tail_length <= {
        LENGTH_FIELD_W'({product_end.auth_bytes, 3'b000}),
        LENGTH_FIELD_W'({product_end.cipher_bytes, 3'b000})
      };
      tail_h1 <= slot_h_powers[product_end.slot][0];
      tail_h2 <= slot_h_powers[product_end.slot][1];
      tail_job_q <= product_end.job;
    end
    tail_stage_job_q <= tail_job_q;
    hash_job <= tail_stage_job_q;
  end

  assign hash_value = tail_block_product ^ tail_length_product;

endmodule
