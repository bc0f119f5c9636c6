// ChaCha20 generator stage

module mcx_chacha_stage
  import mcx_chacha_pkg::*;
#(
    parameter int unsigned FIRST_STEP = 0,
    parameter int unsigned SIDE_W = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic                       in_second,
    input  chacha_state_t              in_state,
    input  chacha_seed_t               in_seed,
    input  logic          [SIDE_W-1:0] in_side,
    output logic                       out_valid,
    output logic                       out_second,
    output chacha_state_t              out_state,
    output chacha_seed_t               out_seed,
    output logic          [SIDE_W-1:0] out_side
);

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned ROW_WORDS = CHACHA_WORDS / QUARTERS;

  // Rotation of each step of a quarter round
  localparam int unsigned ROTATION[CHACHA_QUARTER_STEPS] = '{16, 12, 8, 7};

  chacha_state_t stepped;

  function automatic logic [CHACHA_WORD_W-1:0] rotate_left(input logic [CHACHA_WORD_W-1:0] word,
                                                           input int unsigned amount);
    return (word << amount) | (word >> (CHACHA_WORD_W - amount));
  endfunction

  // One step of the four quarter rounds of a column or a diagonal round. Word a of quarter round
  // q is word q, and b, c and d sit one row down each, moved right by one more word per row in a
  // diagonal round.
  function automatic chacha_state_t add_xor_rotate(input chacha_state_t state,
                                                   input int unsigned step);
    chacha_state_t result;
    int unsigned   kind;
    int unsigned   diagonal;
    int unsigned   a;
    int unsigned   b;
    int unsigned   c;
    int unsigned   d;
    result   = state;
    kind     = step % CHACHA_QUARTER_STEPS;
    diagonal = (step / CHACHA_QUARTER_STEPS) % 2;
    for (int unsigned q = 0; q < QUARTERS; q++) begin
      a = q;
      b = ROW_WORDS + (q + diagonal) % ROW_WORDS;
      c = 2 * ROW_WORDS + (q + 2 * diagonal) % ROW_WORDS;
      d = 3 * ROW_WORDS + (q + 3 * diagonal) % ROW_WORDS;
      if (kind % 2 == 0) begin
        result[a] = state[a] + state[b];
        result[d] = rotate_left(state[d] ^ result[a], ROTATION[kind]);
      end else begin
        result[c] = state[c] + state[d];
        result[b] = rotate_left(state[b] ^ result[c], ROTATION[kind]);
      end
    end
    return result;
  endfunction

  // Apply the steps of this stage
  always_comb begin
    stepped = in_state;
    for (int unsigned s = 0; s < CHACHA_STEPS_PER_STAGE; s++) begin
      stepped = add_xor_rotate(stepped, FIRST_STEP + s);
    end
  end

  // Register the block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_second <= 1'b0;
    end else begin
      out_valid  <= in_valid;
      out_second <= in_second;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_state <= stepped;
      out_seed  <= in_seed;
      out_side  <= in_side;
    end
  end

endmodule
