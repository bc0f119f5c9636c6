// Poly1305 limb arithmetic

// verilator lint_off UNUSEDPARAM
// The multiplier, the power unit and the accumulators share this package and each uses only some of it
package mcx_poly_pkg;

  // Radix 2^26, five limbs for the 130-bit field of p = 2^130 - 5
  localparam int unsigned POLY_LIMB_W = 26;
  localparam int unsigned POLY_LIMBS = 5;
  localparam int unsigned POLY_POWERS = 4;
  localparam int unsigned POLY_VALUE_W = POLY_LIMBS * POLY_LIMB_W;
  localparam int unsigned POLY_BLOCK_W = 128;

  // A partly reduced limb stays below 2^26 + 2^7, so one added message limb fits in 28 bits and
  // a limb times five in 29
  localparam int unsigned POLY_REDUCED_W = POLY_LIMB_W + 1;
  localparam int unsigned POLY_OPERAND_W = POLY_LIMB_W + 2;
  localparam int unsigned POLY_TIMES5_W = POLY_LIMB_W + 3;

  // A column of the product stays below 2^58, and a column after its first carry below 2^32
  localparam int unsigned POLY_CARRY_W = 33;
  localparam int unsigned POLY_COLUMN_W = POLY_LIMB_W + POLY_CARRY_W;

  // Registers from the multiplier operands to its product
  localparam int unsigned POLY_MUL_LATENCY = 4;

  typedef logic [POLY_LIMBS-1:0][POLY_REDUCED_W-1:0] poly_reduced_t;
  typedef logic [POLY_LIMBS-1:0][POLY_OPERAND_W-1:0] poly_operand_t;
  typedef logic [POLY_LIMBS-1:1][POLY_TIMES5_W-1:0] poly_times5_t;

  // Read 16 bytes, byte 0 in the top bits, as a little-endian number
  function automatic logic [POLY_BLOCK_W-1:0] poly_little_endian(
      input logic [POLY_BLOCK_W-1:0] bytes);
    logic [POLY_BLOCK_W-1:0] number;
    for (int i = 0; i < POLY_BLOCK_W / 8; i++) begin
      number[8*i+:8] = bytes[POLY_BLOCK_W-8-8*i+:8];
    end
    return number;
  endfunction

  // Split a number below 2^130 into limbs
  function automatic poly_reduced_t poly_limbs(input logic [POLY_VALUE_W-1:0] number);
    poly_reduced_t limbs;
    for (int k = 0; k < POLY_LIMBS; k++) begin
      limbs[k] = POLY_REDUCED_W'(number[POLY_LIMB_W*k+:POLY_LIMB_W]);
    end
    return limbs;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
