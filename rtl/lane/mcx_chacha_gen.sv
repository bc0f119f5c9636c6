// ChaCha20 block generator

module mcx_chacha_gen
  import mcx_chacha_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Block requests
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic [    CHACHA_KEY_W-1:0] in_key,
    input  logic [  CHACHA_NONCE_W-1:0] in_nonce,
    input  logic [CHACHA_COUNTER_W-1:0] in_counter,
    input  logic [          SIDE_W-1:0] in_side,

    // Keystream blocks in request order, CHACHA_GEN_LATENCY cycles after the request, never held
    output logic                      out_valid,
    output logic [CHACHA_BLOCK_W-1:0] out_block,
    output logic [        SIDE_W-1:0] out_side
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WORD_BYTES = CHACHA_WORD_W / BYTE_W;
  localparam int unsigned KEY_WORDS = CHACHA_KEY_W / CHACHA_WORD_W;
  localparam int unsigned NONCE_WORDS = CHACHA_NONCE_W / CHACHA_WORD_W;
  localparam int unsigned COUNTER_SEED_WORD = KEY_WORDS;
  localparam int unsigned NONCE_SEED_WORD = KEY_WORDS + 1;
  localparam int unsigned LAST = CHACHA_STAGES - 1;

  // Both passes must run the same steps in every stage, so one pass holds whole double rounds
  if (CHACHA_STAGES * CHACHA_STEPS_PER_STAGE % (2 * CHACHA_QUARTER_STEPS) != 0 ||
      CHACHA_STAGES < 2) begin : g_bad_depth
    $error("one pass of %0d stages does not hold whole double rounds", CHACHA_STAGES);
  end

  logic                              request_valid;
  chacha_seed_t                      request_seed;
  logic          [       SIDE_W-1:0] request_side;

  logic                              recirculate;
  logic          [CHACHA_STAGES-1:0] feed_valid;
  logic          [CHACHA_STAGES-1:0] feed_second;
  chacha_state_t                     feed_state    [CHACHA_STAGES];
  chacha_seed_t                      feed_seed     [CHACHA_STAGES];
  logic          [       SIDE_W-1:0] feed_side     [CHACHA_STAGES];
  logic          [CHACHA_STAGES-1:0] stage_valid;
  logic          [CHACHA_STAGES-1:0] stage_second;
  chacha_state_t                     stage_state   [CHACHA_STAGES];
  chacha_seed_t                      stage_seed    [CHACHA_STAGES];
  logic          [       SIDE_W-1:0] stage_side    [CHACHA_STAGES];

  logic                              finish;
  chacha_state_t                     final_sum;
  logic                              final_valid;

  // Turn four bytes, the first at the top, into a little-endian word and back
  function automatic logic [CHACHA_WORD_W-1:0] swap_bytes(input logic [CHACHA_WORD_W-1:0] word);
    logic [CHACHA_WORD_W-1:0] value;
    for (int unsigned i = 0; i < WORD_BYTES; i++) begin
      value[BYTE_W*i+:BYTE_W] = word[CHACHA_WORD_W-1-BYTE_W*i-:BYTE_W];
    end
    return value;
  endfunction

  // Hold requests off while a first-pass block is in the second-to-last stage, because it takes
  // the head in the cycle that a request taken now would need
  assign in_ready = rst_n && !(stage_valid[LAST-1] && !stage_second[LAST-1]);

  // Request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else begin
      request_valid <= in_valid && in_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      for (int unsigned w = 0; w < KEY_WORDS; w++) begin
        request_seed[w] <= swap_bytes(in_key[CHACHA_KEY_W-1-CHACHA_WORD_W*w-:CHACHA_WORD_W]);
      end
      request_seed[COUNTER_SEED_WORD] <= in_counter;
      for (int unsigned w = 0; w < NONCE_WORDS; w++) begin
        request_seed[NONCE_SEED_WORD+w] <=
            swap_bytes(in_nonce[CHACHA_NONCE_W-1-CHACHA_WORD_W*w-:CHACHA_WORD_W]);
      end
      request_side <= in_side;
    end
  end

  // Stages. At the head a block on its first pass comes back, otherwise a new request enters.
  assign recirculate = stage_valid[LAST] && !stage_second[LAST];

  for (genvar k = 0; k < CHACHA_STAGES; k++) begin : g_stage
    if (k == 0) begin : g_head
      assign feed_valid[k]  = recirculate || request_valid;
      assign feed_second[k] = recirculate;
      assign feed_state[k]  = recirculate ? stage_state[LAST] : {request_seed, CHACHA_CONSTANTS};
      assign feed_seed[k]   = recirculate ? stage_seed[LAST] : request_seed;
      assign feed_side[k]   = recirculate ? stage_side[LAST] : request_side;
    end else begin : g_chain
      assign feed_valid[k]  = stage_valid[k-1];
      assign feed_second[k] = stage_second[k-1];
      assign feed_state[k]  = stage_state[k-1];
      assign feed_seed[k]   = stage_seed[k-1];
      assign feed_side[k]   = stage_side[k-1];
    end

    mcx_chacha_stage #(
        .FIRST_STEP(k * CHACHA_STEPS_PER_STAGE),
        .SIDE_W    (SIDE_W)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (feed_valid[k]),
        .in_second (feed_second[k]),
        .in_state  (feed_state[k]),
        .in_seed   (feed_seed[k]),
        .in_side   (feed_side[k]),
        .out_valid (stage_valid[k]),
        .out_second(stage_second[k]),
        .out_state (stage_state[k]),
        .out_seed  (stage_seed[k]),
        .out_side  (stage_side[k])
    );
  end

  // Final add of the input state
  assign finish = stage_valid[LAST] && stage_second[LAST];

  for (genvar w = 0; w < CHACHA_WORDS; w++) begin : g_sum
    if (w < CHACHA_CONSTANT_WORDS) begin : g_constant
      assign final_sum[w] = stage_state[LAST][w] + CHACHA_CONSTANTS[w];
    end else begin : g_seed
      assign final_sum[w] = stage_state[LAST][w] + stage_seed[LAST][w-CHACHA_CONSTANT_WORDS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
    end else begin
      final_valid <= finish;
    end
  end

  // Serialize the words little-endian, keystream byte 0 at the top
  always_ff @(posedge clk) begin
    if (finish) begin
      for (int unsigned w = 0; w < CHACHA_WORDS; w++) begin
        out_block[CHACHA_BLOCK_W-1-CHACHA_WORD_W*w-:CHACHA_WORD_W] <= swap_bytes(final_sum[w]);
      end
      out_side <= stage_side[LAST];
    end
  end

  assign out_valid = rst_n && final_valid;

endmodule
