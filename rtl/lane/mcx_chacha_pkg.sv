// ChaCha20-Poly1305 lane constants

// verilator lint_off UNUSEDPARAM
// The generator and the suite core share this package and each uses only some of it
package mcx_chacha_pkg;

  localparam int unsigned CHACHA_BLOCK_W = 512;
  localparam int unsigned CHACHA_KEY_W = 256;
  localparam int unsigned CHACHA_NONCE_W = 96;
  localparam int unsigned CHACHA_COUNTER_W = 32;
  localparam int unsigned CHACHA_DOUBLE_ROUNDS = 10;

  // State words, of which the first four are constants
  localparam int unsigned CHACHA_WORD_W = 32;
  localparam int unsigned CHACHA_WORDS = 16;
  localparam int unsigned CHACHA_CONSTANT_WORDS = 4;
  localparam int unsigned CHACHA_SEED_WORDS = CHACHA_WORDS - CHACHA_CONSTANT_WORDS;

  // Add-xor-rotate steps of one block, each on the four quarter rounds of a round side by side
  localparam int unsigned CHACHA_QUARTER_STEPS = 4;
  localparam int unsigned CHACHA_STEPS = 2 * CHACHA_QUARTER_STEPS * CHACHA_DOUBLE_ROUNDS;

  // Add-xor-rotate steps in one generator stage, and the stages that every block passes twice
  localparam int unsigned CHACHA_STEPS_PER_STAGE = 2;
  localparam int unsigned CHACHA_PASSES = 2;
  localparam int unsigned CHACHA_STAGES = CHACHA_STEPS / (CHACHA_PASSES * CHACHA_STEPS_PER_STAGE);

  // Cycles from an accepted request to its keystream block: the request register, both passes
  // and the final add
  localparam int unsigned CHACHA_GEN_LATENCY = CHACHA_PASSES * CHACHA_STAGES + 2;

  // Keystream entries of 16 bytes that the generator round trip needs in flight
  localparam int unsigned CHACHA_KEYSTREAM_DEPTH = 96;

  // Key slots, held from job entry until the last block has entered the generator
  localparam int unsigned CHACHA_KEY_SLOTS = 8;

  // Working state (word 0 in bits 31:0) and the twelve words after the constants
  typedef logic [CHACHA_WORDS-1:0][CHACHA_WORD_W-1:0] chacha_state_t;
  typedef logic [CHACHA_SEED_WORDS-1:0][CHACHA_WORD_W-1:0] chacha_seed_t;

  // Words 0 to 3, "expand 32-byte k"
  localparam logic [CHACHA_CONSTANT_WORDS-1:0][CHACHA_WORD_W-1:0] CHACHA_CONSTANTS = {
    32'h6b20_6574, 32'h7962_2d32, 32'h3320_646e, 32'h6170_7865
  };

endpackage
// verilator lint_on UNUSEDPARAM
