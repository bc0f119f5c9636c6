// Poly1305 key sets and power unit

module mcx_poly_pow
  import mcx_poly_pkg::*;
#(
    parameter int unsigned BLOCK_COUNT_W = 11,
    parameter int unsigned SETS = 3,
    parameter int unsigned SET_W = $clog2(SETS)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 key_valid,
    output logic                                                 key_ready,
    input  logic          [            255:0]                    key,
    input  logic          [BLOCK_COUNT_W-1:0]                    key_blocks,
    input  logic                                                 release_valid,
    output logic          [         SETS-1:0][  POLY_POWERS-1:0] set_present,
    output poly_reduced_t [         SETS-1:0][  POLY_POWERS-1:0] set_powers,
    output logic          [         SETS-1:0][ POLY_BLOCK_W-1:0] set_s,
    output logic          [         SETS-1:0][BLOCK_COUNT_W-1:0] set_blocks
);

  localparam int unsigned POWER_W = $clog2(POLY_POWERS);
  localparam logic [POLY_BLOCK_W-1:0] CLAMP = 128'h0ffffffc_0ffffffc_0ffffffc_0fffffff;
  localparam logic [POWER_W-1:0] POWER_R2 = POWER_W'(1);
  localparam logic [POWER_W-1:0] POWER_R3 = POWER_W'(2);
  localparam logic [POWER_W-1:0] POWER_R4 = POWER_W'(3);

  typedef enum logic [1:0] {
    PRODUCT_SQUARE,
    PRODUCT_FOURTH,
    PRODUCT_CUBE
  } product_e;

  typedef struct packed {
    logic               valid;
    logic [SET_W-1:0]   set;
    logic [POWER_W-1:0] power;
  } product_tag_t;

  // Ring of sets, filled and released in job order
  logic [SET_W-1:0] write_set_q;
  logic [SET_W-1:0] head_set_q;
  logic [SETS-1:0] used_q;
  logic [SETS-1:0] need_square_q;
  logic [SETS-1:0] need_fourth_q;
  logic [SETS-1:0] need_cube_q;
  logic [SETS-1:0] square_back;
  logic [SETS-1:0] want_fourth;
  logic [SETS-1:0] want_cube;
  logic [SETS-1:0] uses_fourth_q;
  logic [SETS-1:0] uses_cube_q;
  logic [SETS-1:0] pending;
  logic [SETS-1:0] grant;
  logic write_free;
  logic key_accept;
  logic [POLY_BLOCK_W-1:0] clamped_r;

  // Multiplier issue
  logic issue_valid;
  logic [SET_W-1:0] issue_set;
  product_e issue_product;
  poly_reduced_t issue_a;
  poly_reduced_t issue_b;
  poly_times5_t issue_b_times5;
  poly_times5_t [SETS-1:0] r1_times5;
  poly_times5_t [SETS-1:0] r2_times5;
  poly_times5_t product_times5;
  poly_reduced_t key_r;
  poly_times5_t key_r_times5;
  poly_operand_t operand_a;
  poly_reduced_t product;
  product_tag_t [POLY_MUL_LATENCY-1:0] tag_q;
  product_tag_t returning;
  product_tag_t product_tag;

  function automatic logic [SET_W-1:0] next_set(input logic [SET_W-1:0] set);
    return set == SET_W'(SETS - 1) ? '0 : set + 1'b1;
  endfunction

  always_comb begin
    write_free = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      if (write_set_q == SET_W'(set)) write_free = !used_q[set];
    end
  end

  assign key_ready  = rst_n && write_free;
  assign key_accept = key_valid && key_ready;
  assign clamped_r  = poly_little_endian(key[255:128]) & CLAMP;

  // A product of r^2 makes the higher powers wanted at once. A job of n blocks needs powers up
  // to r^n only, which the key acceptance notes for each set. The square is marked a cycle before
  // it leaves the multiplier, to keep the compare off the issue path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_back <= '0;
    end else begin
      for (int set = 0; set < SETS; set++) begin
        square_back[set] <= returning.valid && returning.power == POWER_R2 &&
            returning.set == SET_W'(set);
      end
    end
  end

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      want_fourth[set] = need_fourth_q[set] || (square_back[set] && uses_fourth_q[set]);
      want_cube[set] = need_cube_q[set] || (square_back[set] && uses_cube_q[set]);
      pending[set] = need_square_q[set] || want_fourth[set] || want_cube[set];
    end
  end

  // Oldest job first, so the set wanted soonest finishes first. Cubes wait behind squares and
  // fourth powers, because a job takes r^3 only for its third block from the end, and a square
  // held back would delay the next job's r^4 and cost a 64-byte frame a cycle.
  always_comb begin
    logic [SETS-1:0] urgent;
    logic [SETS-1:0][SET_W-1:0] age;
    for (int set = 0; set < SETS; set++) begin
      urgent[set] = need_square_q[set] || want_fourth[set];
      age[set] = '0;
      for (int offset = 0; offset < SETS; offset++) begin
        if (head_set_q == SET_W'((set + SETS - offset) % SETS)) age[set] = SET_W'(offset);
      end
    end
    grant = '0;
    for (int set = 0; set < SETS; set++) begin
      grant[set] = urgent[set];
      for (int other = 0; other < SETS; other++) begin
        if (urgent[other] && age[other] < age[set]) grant[set] = 1'b0;
      end
    end
    if (urgent == '0) begin
      for (int set = 0; set < SETS; set++) begin
        grant[set] = pending[set];
        for (int other = 0; other < SETS; other++) begin
          if (pending[other] && age[other] < age[set]) grant[set] = 1'b0;
        end
      end
    end
  end

  // Keep r and r^2 times five beside the powers, because synthesis would share one scaling adder
  // behind the operand select
  assign key_r = poly_limbs(POLY_VALUE_W'(clamped_r));

  mcx_poly_times5 u_key_times5 (
      .value (key_r),
      .times5(key_r_times5)
  );

  mcx_poly_times5 u_product_times5 (
      .value (product),
      .times5(product_times5)
  );

  always_ff @(posedge clk) begin
    if (key_accept) begin
      r1_times5[write_set_q] <= key_r_times5;
    end
    if (product_tag.valid && product_tag.power == POWER_R2) begin
      r2_times5[product_tag.set] <= product_times5;
    end
  end

  // Square r, then r^2 by itself and by r, taking r^2 from the multiplier as it returns
  always_comb begin
    issue_valid = grant != '0;
    issue_set = '0;
    issue_product = PRODUCT_CUBE;
    issue_a = '0;
    issue_b = '0;
    issue_b_times5 = '0;
    for (int set = 0; set < SETS; set++) begin
      if (grant[set]) begin
        issue_set = SET_W'(set);
        issue_product = need_square_q[set] ? PRODUCT_SQUARE :
            want_fourth[set] ? PRODUCT_FOURTH : PRODUCT_CUBE;
      end
    end
    for (int set = 0; set < SETS; set++) begin
      poly_reduced_t r2;
      poly_times5_t  r2_scaled;
      r2 = square_back[set] ? product : set_powers[set][POWER_R2];
      r2_scaled = square_back[set] ? product_times5 : r2_times5[set];
      if (grant[set]) begin
        issue_a = need_square_q[set] ? set_powers[set][0] : r2;
        if (!need_square_q[set] && want_fourth[set]) begin
          issue_b = r2;
          issue_b_times5 = r2_scaled;
        end else begin
          issue_b = set_powers[set][0];
          issue_b_times5 = r1_times5[set];
        end
      end
    end
  end

  for (genvar k = 0; k < POLY_LIMBS; k++) begin : g_operand
    assign operand_a[k] = POLY_OPERAND_W'(issue_a[k]);
  end

  mcx_poly_mul u_multiply (
      .clk             (clk),
      .operand_a       (operand_a),
      .operand_b       (issue_b),
      .operand_b_times5(issue_b_times5),
      .product         (product)
  );

  // Product tags beside the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q[0].valid <= issue_valid;
      tag_q[0].set <= issue_set;
      tag_q[0].power <= issue_product == PRODUCT_SQUARE ? POWER_R2 :
          issue_product == PRODUCT_FOURTH ? POWER_R4 : POWER_R3;
      for (int stage = 1; stage < POLY_MUL_LATENCY; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign returning   = tag_q[POLY_MUL_LATENCY-2];
  assign product_tag = tag_q[POLY_MUL_LATENCY-1];

  // Set control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_set_q <= '0;
      head_set_q <= '0;
      used_q <= '0;
      need_square_q <= '0;
      need_fourth_q <= '0;
      need_cube_q <= '0;
      set_present <= '0;
    end else begin
      // A job takes its last block only once every power it uses is in, so no product of its
      // own is still owed when its set is released
      if (release_valid) begin
        head_set_q <= next_set(head_set_q);
        for (int set = 0; set < SETS; set++) begin
          if (head_set_q == SET_W'(set)) begin
            used_q[set] <= 1'b0;
            set_present[set] <= '0;
          end
        end
      end

      if (key_accept) begin
        write_set_q <= next_set(write_set_q);
        used_q[write_set_q] <= 1'b1;
        need_square_q[write_set_q] <= 1'b1;
        set_present[write_set_q] <= POLY_POWERS'(1);
      end

      for (int set = 0; set < SETS; set++) begin
        need_fourth_q[set] <= want_fourth[set];
        need_cube_q[set]   <= want_cube[set];
      end

      if (issue_valid) begin
        case (issue_product)
          PRODUCT_SQUARE: need_square_q[issue_set] <= 1'b0;
          PRODUCT_FOURTH: need_fourth_q[issue_set] <= 1'b0;
          default: need_cube_q[issue_set] <= 1'b0;
        endcase
      end

      if (product_tag.valid) begin
        set_present[product_tag.set][product_tag.power] <= 1'b1;
      end
    end
  end

  // Block counts steer the power select and the block accept, so they take a reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_blocks <= '0;
      uses_fourth_q <= '0;
      uses_cube_q <= '0;
    end else if (key_accept) begin
      set_blocks[write_set_q] <= key_blocks;
      uses_fourth_q[write_set_q] <= int'(key_blocks) >= POLY_POWERS;
      uses_cube_q[write_set_q] <= int'(key_blocks) >= 3;
    end
  end

  // Key material and powers are data and take no reset
  always_ff @(posedge clk) begin
    if (key_accept) begin
      set_powers[write_set_q][0] <= key_r;
      set_s[write_set_q] <= poly_little_endian(key[127:0]);
    end
    if (product_tag.valid) begin
      set_powers[product_tag.set][product_tag.power] <= product;
    end
  end

endmodule
