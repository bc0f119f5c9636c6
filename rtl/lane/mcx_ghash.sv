// GHASH with four interleaved accumulators

module mcx_ghash #(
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
    output logic [             127:0]                      hash_value
);

  localparam int unsigned BLOCK_W = 128;

  logic [BLOCK_W-1:0] multiply_a;
  logic [BLOCK_W-1:0] multiply_b;
  logic [BLOCK_W-1:0] product;
  logic [BLOCK_W-1:0] tail_block;
  logic [BLOCK_W-1:0] tail_h2;
  logic [BLOCK_W-1:0] tail_length;
  logic [BLOCK_W-1:0] tail_h1;
  logic [BLOCK_W-1:0] tail_block_product;
  logic [BLOCK_W-1:0] tail_length_product;

  // Stream, accumulators and tail registers
  mcx_ghash_stream #(
      .KEY_SLOTS(KEY_SLOTS),
      .SLOT_W(SLOT_W),
      .H_POWERS(H_POWERS),
      .JOB_W(JOB_W),
      .BLOCK_COUNT_W(BLOCK_COUNT_W),
      .AUTH_BYTES_W(AUTH_BYTES_W),
      .CIPHER_BYTES_W(CIPHER_BYTES_W)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_empty(in_empty),
      .in_first(in_first),
      .in_last(in_last),
      .in_block(in_block),
      .in_bytes(in_bytes),
      .job_aad(job_aad),
      .job_shift(job_shift),
      .job_main_blocks(job_main_blocks),
      .job_auth_bytes(job_auth_bytes),
      .job_cipher_bytes(job_cipher_bytes),
      .job_slot(job_slot),
      .job_index(job_index),
      .slot_h_powers(slot_h_powers),
      .hash_valid(hash_valid),
      .hash_job(hash_job),
      .multiply_a(multiply_a),
      .multiply_b(multiply_b),
      .product(product),
      .tail_block(tail_block),
      .tail_h2(tail_h2),
      .tail_length(tail_length),
      .tail_h1(tail_h1),
      .tail_block_product(tail_block_product),
      .tail_length_product(tail_length_product),
      .hash_value(hash_value)
  );

  // Multipliers
  mcx_gf128_mul u_main_multiply (
      .clk      (clk),
      .operand_a(multiply_a),
      .operand_b(multiply_b),
      .product  (product)
  );

  mcx_gf128_mul u_tail_block_multiply (
      .clk      (clk),
      .operand_a(tail_block),
      .operand_b(tail_h2),
      .product  (tail_block_product)
  );

  mcx_gf128_mul u_tail_length_multiply (
      .clk      (clk),
      .operand_a(tail_length),
      .operand_b(tail_h1),
      .product  (tail_length_product)
  );

endmodule
