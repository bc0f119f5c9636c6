// GF(2^128) multiplier, two stages

module mcx_gf128_mul (
    input  logic         clk,
    input  logic [127:0] operand_a,
    input  logic [127:0] operand_b,
    output logic [127:0] product
);

  localparam int unsigned WIDTH = 128;
  localparam int unsigned HALF = WIDTH / 2;
  localparam int unsigned PARTIAL_W = WIDTH + HALF - 1;
  localparam int unsigned FULL_W = 2 * WIDTH - 1;
  localparam int unsigned FOLD_W = WIDTH + 6;

  logic [WIDTH-1:0] poly_a;
  logic [WIDTH-1:0] poly_b;
  logic [PARTIAL_W-1:0] partial_low;
  logic [PARTIAL_W-1:0] partial_high;
  logic [PARTIAL_W-1:0] partial_low_q;
  logic [PARTIAL_W-1:0] partial_high_q;
  logic [FULL_W-1:0] full;
  logic [FOLD_W-1:0] folded;
  logic [WIDTH-1:0] refolded;
  logic [WIDTH-1:0] reduced;
  logic [WIDTH-1:0] product_bits;

  // Carry-less product of a 128-bit and a 64-bit polynomial. Each output bit is a reduction XOR of
  // its own column so that synthesis sees balanced trees rather than a chain.
  function automatic logic [PARTIAL_W-1:0] clmul_half(input logic [WIDTH-1:0] a,
                                                      input logic [HALF-1:0] b);
    logic [HALF-1:0][PARTIAL_W-1:0] rows;
    logic [HALF-1:0] column;
    logic [PARTIAL_W-1:0] result;
    for (int j = 0; j < HALF; j++) begin
      rows[j] = (PARTIAL_W'(a) << j) & {PARTIAL_W{b[j]}};
    end
    for (int k = 0; k < PARTIAL_W; k++) begin
      for (int j = 0; j < HALF; j++) begin
        column[j] = rows[j][k];
      end
      result[k] = ^column;
    end
    return result;
  endfunction

  // Multiply by x^7 + x^2 + x + 1, the image of x^128 in the field
  function automatic logic [FOLD_W-1:0] times_tail(input logic [WIDTH-2:0] value);
    logic [FOLD_W-1:0] wide;
    wide = FOLD_W'(value);
    return wide ^ (wide << 1) ^ (wide << 2) ^ (wide << 7);
  endfunction

  // Reverse bit order, since GCM puts x^0 in the first bit of the block
  for (genvar i = 0; i < WIDTH; i++) begin : g_reverse
    assign poly_a[i] = operand_a[WIDTH-1-i];
    assign poly_b[i] = operand_b[WIDTH-1-i];
    assign product_bits[WIDTH-1-i] = reduced[i];
  end

  // Two half products
  assign partial_low  = clmul_half(poly_a, poly_b[HALF-1:0]);
  assign partial_high = clmul_half(poly_a, poly_b[WIDTH-1:HALF]);

  always_ff @(posedge clk) begin
    partial_low_q  <= partial_low;
    partial_high_q <= partial_high;
  end

  // Combine them and reduce modulo x^128 + x^7 + x^2 + x + 1
  assign full = FULL_W'(partial_low_q) ^ (FULL_W'(partial_high_q) << HALF);
  assign folded = times_tail(full[FULL_W-1:WIDTH]);
  assign refolded = WIDTH'(times_tail((WIDTH - 1)'(folded[FOLD_W-1:WIDTH])));
  assign reduced = full[WIDTH-1:0] ^ folded[WIDTH-1:0] ^ refolded;

  always_ff @(posedge clk) begin
    product <= product_bits;
  end

endmodule
