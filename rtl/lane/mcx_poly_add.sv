// Parallel-prefix adder

module mcx_poly_add #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [WIDTH-1:0] sum
);

  // Synthesis maps a plain add to a ripple chain, and folds a hand-written carry select back into
  // one, so the carries come from a Kogge-Stone network of generate and propagate bits instead
  localparam int unsigned CARRY_BITS = WIDTH > 1 ? WIDTH - 1 : 1;
  localparam int unsigned LEVELS = $clog2(CARRY_BITS);

  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] carry;

  assign half_sum = a ^ b;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    // Propagate bits of finished positions go unread at the last levels
    // verilator lint_off UNUSEDSIGNAL
    logic [CARRY_BITS-1:0] generate_bits;
    logic [CARRY_BITS-1:0] propagate_bits;
    // verilator lint_on UNUSEDSIGNAL

    if (level == 0) begin : g_bits
      assign generate_bits  = CARRY_BITS'(a & b);
      assign propagate_bits = CARRY_BITS'(half_sum);
    end else begin : g_combine
      localparam int unsigned DISTANCE = 1 << (level - 1);
      for (genvar i = 0; i < CARRY_BITS; i++) begin : g_bit
        if (i >= DISTANCE) begin : g_join
          assign generate_bits[i] = g_level[level-1].generate_bits[i] |
              (g_level[level-1].propagate_bits[i] & g_level[level-1].generate_bits[i-DISTANCE]);
          assign propagate_bits[i] = g_level[level-1].propagate_bits[i] &
              g_level[level-1].propagate_bits[i-DISTANCE];
        end else begin : g_pass
          assign generate_bits[i]  = g_level[level-1].generate_bits[i];
          assign propagate_bits[i] = g_level[level-1].propagate_bits[i];
        end
      end
    end
  end

  if (WIDTH > 1) begin : g_carries
    assign carry = {g_level[LEVELS].generate_bits, 1'b0};
  end else begin : g_no_carry
    assign carry = '0;
  end

  assign sum = half_sum ^ carry;

endmodule
