// Poly1305 final reduction and tag

module mcx_poly_final
  import mcx_poly_pkg::*;
#(
    parameter int unsigned SUM_W = POLY_REDUCED_W + 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic [  POLY_LIMBS-1:0][SUM_W-1:0] in_sum,
    input  logic [POLY_BLOCK_W-1:0]            in_s,
    output logic                               tag_valid,
    output logic [POLY_BLOCK_W-1:0]            tag
);

  localparam int unsigned SPILL_W = SUM_W - POLY_LIMB_W;
  localparam int unsigned TOP_W = POLY_BLOCK_W - (POLY_LIMBS - 1) * POLY_LIMB_W;
  localparam int unsigned LIMB_SUM_W = POLY_LIMB_W + 2;
  localparam int unsigned CARRIES = 3;
  localparam int unsigned WRAP_CARRIES = 2;
  localparam int unsigned CARRY_W = LIMB_SUM_W - POLY_LIMB_W;
  localparam int unsigned LATENCY = 3;

  typedef logic [LIMB_SUM_W-1:0] limb_sum_t;
  typedef logic [POLY_LIMBS-1:0][POLY_LIMB_W-1:0] limbs_t;

  logic [LATENCY-1:0] valid_q;
  logic [POLY_LIMBS-1:0][SUM_W-1:0] sum_q;
  logic [POLY_BLOCK_W-1:0] s_q;

  // Limbs of the sum and of s, with the spill of the limb below
  limbs_t low;
  limbs_t s_limbs;
  poly_reduced_t spill_in;

  // Limb sums for every carry that can come in, and the carries of the value plus 5
  limb_sum_t low_plain_q;
  limb_sum_t low_wrapped_q;
  logic low_wrap_q;
  limb_sum_t [POLY_LIMBS-1:1][CARRIES-1:0] plain_q;
  logic [POLY_LIMBS-1:1][WRAP_CARRIES-1:0] wrap_q;

  // Carry resolution
  logic [POLY_LIMBS-1:1][CARRY_W-1:0] plain_in;
  logic [POLY_LIMBS-1:1][CARRY_W-1:0] wrapped_in;
  logic above_p;
  limbs_t result;

  // Pick the sum for a carry of 0, 1 or 2, reading bit 1 as 2 so the select stays in range
  function automatic logic [CARRY_W-1:0] carry_for(input limb_sum_t [CARRIES-1:0] sums,
                                                   input logic [CARRY_W-1:0] carry);
    return carry[1] ? sums[2][LIMB_SUM_W-1:POLY_LIMB_W] :
        carry[0] ? sums[1][LIMB_SUM_W-1:POLY_LIMB_W] : sums[0][LIMB_SUM_W-1:POLY_LIMB_W];
  endfunction

  function automatic logic [POLY_LIMB_W-1:0] limb_for(input limb_sum_t [CARRIES-1:0] sums,
                                                      input logic [CARRY_W-1:0] carry);
    return carry[1] ? sums[2][POLY_LIMB_W-1:0] :
        carry[0] ? sums[1][POLY_LIMB_W-1:0] : sums[0][POLY_LIMB_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    sum_q <= in_sum;
    s_q   <= in_s;
  end

  // Fold the limb spills once more, which leaves the value below 2p
  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_limb
    localparam int unsigned BELOW = (k + POLY_LIMBS - 1) % POLY_LIMBS;
    logic [SPILL_W-1:0] spill;

    assign spill = sum_q[BELOW][SUM_W-1:POLY_LIMB_W];
    if (k == 0) begin : g_wrap
      assign spill_in[k] = POLY_REDUCED_W'({spill, 2'b00}) + POLY_REDUCED_W'(spill);
    end else begin : g_straight
      assign spill_in[k] = POLY_REDUCED_W'(spill);
    end
    assign low[k] = sum_q[k][POLY_LIMB_W-1:0];
    assign s_limbs[k] = POLY_LIMB_W'(s_q >> (POLY_LIMB_W * k));
  end

  // Add each limb for every carry it can receive, for the value plus s and the value plus 5, so
  // the carries pass all five limbs in the next stage through selects alone. A limb plus s
  // receives a carry of at most 2 and the value plus 5 a carry of at most 1.
  always_ff @(posedge clk) begin
    low_plain_q <= LIMB_SUM_W'(low[0]) + LIMB_SUM_W'(spill_in[0]) + LIMB_SUM_W'(s_limbs[0]);
    low_wrapped_q <= LIMB_SUM_W'(low[0]) + LIMB_SUM_W'(spill_in[0]) + LIMB_SUM_W'(s_limbs[0]) +
        LIMB_SUM_W'(5);
    low_wrap_q <= LIMB_SUM_W'(low[0]) + LIMB_SUM_W'(spill_in[0]) + LIMB_SUM_W'(5) >=
        LIMB_SUM_W'(1 << POLY_LIMB_W);
    for (int k = 1; k < POLY_LIMBS; k++) begin
      for (int c = 0; c < CARRIES; c++) begin
        plain_q[k][c] <= LIMB_SUM_W'(low[k]) + LIMB_SUM_W'(spill_in[k]) +
            LIMB_SUM_W'(s_limbs[k]) + LIMB_SUM_W'(c);
      end
      for (int c = 0; c < WRAP_CARRIES; c++) begin
        wrap_q[k][c] <= LIMB_SUM_W'(low[k]) + LIMB_SUM_W'(spill_in[k]) + LIMB_SUM_W'(c) >=
            LIMB_SUM_W'(1 << POLY_LIMB_W);
      end
    end
  end

  // Pass the carries up the limbs on the carry bits alone, so the wide selects hang off the
  // chain. Above limb 0 the value plus 5 plus s differs from the value plus s only in its
  // carry, so both select from the same sums.
  always_comb begin
    logic wrap_carry;
    logic [CARRY_W-1:0] plain_carry;
    logic [CARRY_W-1:0] wrapped_carry;
    wrap_carry = low_wrap_q;
    plain_carry = low_plain_q[LIMB_SUM_W-1:POLY_LIMB_W];
    wrapped_carry = low_wrapped_q[LIMB_SUM_W-1:POLY_LIMB_W];
    for (int k = 1; k < POLY_LIMBS; k++) begin
      plain_in[k] = plain_carry;
      wrapped_in[k] = wrapped_carry;
      plain_carry = carry_for(plain_q[k], plain_carry);
      wrapped_carry = carry_for(plain_q[k], wrapped_carry);
      wrap_carry = wrap_q[k][wrap_carry];
    end
    above_p = wrap_carry;
  end

  // Take the value less p when it reaches p
  always_comb begin
    result[0] = above_p ? low_wrapped_q[POLY_LIMB_W-1:0] : low_plain_q[POLY_LIMB_W-1:0];
    for (int k = 1; k < POLY_LIMBS; k++) begin
      result[k] = limb_for(plain_q[k], above_p ? wrapped_in[k] : plain_in[k]);
    end
  end

  // Keep 128 bits in little-endian byte order
  always_ff @(posedge clk) begin
    tag <= poly_little_endian({result[POLY_LIMBS-1][TOP_W-1:0], result[POLY_LIMBS-2:0]});
  end

  assign tag_valid = valid_q[LATENCY-1];

endmodule
