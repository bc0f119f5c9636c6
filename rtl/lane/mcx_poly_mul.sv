// Multiplier modulo 2^130 - 5, four registers deep

module mcx_poly_mul
  import mcx_poly_pkg::*;
(
    input  logic          clk,
    input  poly_operand_t operand_a,
    input  poly_reduced_t operand_b,
    input  poly_times5_t  operand_b_times5,
    output poly_reduced_t product
);

  localparam int unsigned PAIRS = POLY_LIMBS;
  localparam int unsigned TREE_ROWS = PAIRS * POLY_OPERAND_W;
  localparam int unsigned TREE_LEFT = 4;
  localparam int unsigned FOLD_ROWS = 3 * TREE_LEFT;

  typedef logic [POLY_LIMBS-1:0][TREE_LEFT-1:0][POLY_COLUMN_W-1:0] columns_t;
  typedef logic [POLY_LIMBS-1:0][POLY_CARRY_W-1:0] carried_t;

  poly_operand_t a_q;
  poly_reduced_t b_q;
  poly_times5_t b_times5_q;
  columns_t columns;
  columns_t columns_q;
  carried_t carried;
  carried_t carried_q;
  poly_reduced_t reduced;

  // Operand b comes with its limbs times five as well, since 2^130 folds to 5
  always_ff @(posedge clk) begin
    a_q <= operand_a;
    b_q <= operand_b;
    b_times5_q <= operand_b_times5;
  end

  // Partial products of each column, reduced to four rows. Column k takes a_i * b_j for i + j = k
  // and 5 * a_i * b_j for i + j = k + 5. The last two full-adder levels wait for the next stage,
  // which has room for them.
  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_column
    logic [TREE_ROWS-1:0][POLY_COLUMN_W-1:0] rows;

    for (genvar i = 0; i < PAIRS; i++) begin : g_pair
      localparam int unsigned J = (k + POLY_LIMBS - i) % POLY_LIMBS;
      logic [POLY_COLUMN_W-1:0] multiplicand;

      if (i <= k) begin : g_plain
        assign multiplicand = POLY_COLUMN_W'(b_q[J]);
      end else begin : g_folded
        assign multiplicand = POLY_COLUMN_W'(b_times5_q[J]);
      end

      for (genvar bit_index = 0; bit_index < POLY_OPERAND_W; bit_index++) begin : g_row
        assign rows[POLY_OPERAND_W*i+bit_index] =
            a_q[i][bit_index] ? multiplicand << bit_index : '0;
      end
    end

    mcx_poly_csa #(
        .ROWS (TREE_ROWS),
        .WIDTH(POLY_COLUMN_W),
        .LEFT (TREE_LEFT)
    ) u_tree (
        .rows     (rows),
        .left_rows(columns[k])
    );
  end

  always_ff @(posedge clk) begin
    columns_q <= columns;
  end

  // First carry, taken in parallel. Every row of the tree stays below 2^58, the bound of a whole
  // column, so no carry falls off its top and the high parts add up to the column's carry exactly.
  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_carry
    localparam int unsigned BELOW = (k + POLY_LIMBS - 1) % POLY_LIMBS;
    logic [FOLD_ROWS-1:0][POLY_CARRY_W-1:0] rows;
    logic [1:0][POLY_CARRY_W-1:0] pair;

    for (genvar row = 0; row < TREE_LEFT; row++) begin : g_row
      logic [POLY_CARRY_W-1:0] high;
      assign high = columns_q[BELOW][row][POLY_COLUMN_W-1:POLY_LIMB_W];
      assign rows[row] = POLY_CARRY_W'(columns_q[k][row][POLY_LIMB_W-1:0]);
      assign rows[TREE_LEFT+row] = high;

      // The carry out of the top column comes back five times over
      if (k == 0) begin : g_wrap
        assign rows[2*TREE_LEFT+row] = high << 2;
      end else begin : g_straight
        assign rows[2*TREE_LEFT+row] = '0;
      end
    end

    mcx_poly_csa #(
        .ROWS (FOLD_ROWS),
        .WIDTH(POLY_CARRY_W)
    ) u_fold (
        .rows     (rows),
        .left_rows(pair)
    );

    mcx_poly_add #(
        .WIDTH(POLY_CARRY_W)
    ) u_add (
        .a  (pair[0]),
        .b  (pair[1]),
        .sum(carried[k])
    );
  end

  always_ff @(posedge clk) begin
    carried_q <= carried;
  end

  // Second carry leaves every limb below 2^26 + 2^7
  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_reduce
    localparam int unsigned BELOW = (k + POLY_LIMBS - 1) % POLY_LIMBS;
    localparam int unsigned SPILL_W = POLY_CARRY_W - POLY_LIMB_W;
    logic [SPILL_W-1:0] spill;
    logic [POLY_REDUCED_W-1:0] spill_in;

    assign spill = carried_q[BELOW][POLY_CARRY_W-1:POLY_LIMB_W];
    if (k == 0) begin : g_wrap
      assign spill_in = POLY_REDUCED_W'({spill, 2'b00}) + POLY_REDUCED_W'(spill);
    end else begin : g_straight
      assign spill_in = POLY_REDUCED_W'(spill);
    end
    mcx_poly_add #(
        .WIDTH(POLY_REDUCED_W)
    ) u_add (
        .a  (POLY_REDUCED_W'(carried_q[k][POLY_LIMB_W-1:0])),
        .b  (spill_in),
        .sum(reduced[k])
    );
  end

  always_ff @(posedge clk) begin
    product <= reduced;
  end

endmodule
