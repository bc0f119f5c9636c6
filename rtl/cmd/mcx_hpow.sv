// Hash subkey and its powers

module mcx_hpow #(
    parameter int unsigned ROUND_KEYS = 15,
    parameter int unsigned H_POWERS   = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         aes256,
    input  logic [ROUND_KEYS-1:0][127:0] round_keys,
    output logic                         busy,
    output logic                         done,
    output logic [  H_POWERS-1:0][127:0] h_powers
);

  localparam int unsigned ROUNDS_128 = 10;
  localparam int unsigned ROUNDS_256 = ROUND_KEYS - 1;
  localparam int unsigned ROUND_W = $clog2(ROUND_KEYS);
  localparam int unsigned STEP_W = 3;

  // Square H, then multiply H^2 by H and by H^2 back to back, each product two cycles later
  localparam logic [STEP_W-1:0] STEP_SQUARE = 3'd0;
  localparam logic [STEP_W-1:0] STEP_H2 = 3'd2;
  localparam logic [STEP_W-1:0] STEP_CUBE = 3'd3;
  localparam logic [STEP_W-1:0] STEP_FOURTH = 3'd4;
  localparam logic [STEP_W-1:0] STEP_H3 = 3'd5;
  localparam logic [STEP_W-1:0] STEP_H4 = 3'd6;

  typedef enum logic [1:0] {
    IDLE,
    CIPHER,
    MULTIPLY
  } state_e;

  state_e state;
  logic aes256_q;
  logic [ROUND_W-1:0] round;
  logic [STEP_W-1:0] step;
  logic [127:0] cipher_state;
  logic [127:0] round_out;
  logic last_round;
  logic [127:0] multiply_a;
  logic [127:0] multiply_b;
  logic [127:0] product;
  logic [2**ROUND_W-1:0][127:0] round_key_slots;

  assign busy = state != IDLE;
  assign last_round = int'(round) == (aes256_q ? ROUNDS_256 : ROUNDS_128);

  // Widen the round keys to every round number, so every round reads a defined key
  assign round_key_slots = (2 ** ROUND_W * 128)'(round_keys);

  // H = E(K, 0), one round per cycle
  mcx_aes_round u_round (
      .state_in   (cipher_state),
      .round_key  (round_key_slots[round]),
      .final_round(last_round),
      .bypass     (1'b0),
      .state_out  (round_out)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      done  <= 1'b0;
      round <= '0;
      step  <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        IDLE: begin
          if (start) begin
            state <= CIPHER;
            round <= ROUND_W'(1);
          end
        end
        CIPHER: begin
          round <= round + 1'b1;
          if (last_round) begin
            state <= MULTIPLY;
            step  <= STEP_SQUARE;
          end
        end
        MULTIPLY: begin
          step <= step + 1'b1;
          if (step == STEP_H4) begin
            state <= IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == IDLE && start) begin
      aes256_q <= aes256;
      cipher_state <= round_keys[0];
    end else if (state == CIPHER) begin
      cipher_state <= round_out;
      if (last_round) begin
        h_powers[0] <= round_out;
      end
    end
  end

  // Powers H^2 to H^4
  always_comb begin
    case (step)
      STEP_SQUARE: begin
        multiply_a = h_powers[0];
        multiply_b = h_powers[0];
      end
      STEP_CUBE: begin
        multiply_a = h_powers[1];
        multiply_b = h_powers[0];
      end
      STEP_FOURTH: begin
        multiply_a = h_powers[1];
        multiply_b = h_powers[1];
      end
      default: begin
        multiply_a = h_powers[0];
        multiply_b = h_powers[0];
      end
    endcase
  end

  mcx_gf128_mul u_multiply (
      .clk      (clk),
      .operand_a(multiply_a),
      .operand_b(multiply_b),
      .product  (product)
  );

  always_ff @(posedge clk) begin
    if (state == MULTIPLY) begin
      case (step)
        STEP_H2: h_powers[1] <= product;
        STEP_H3: h_powers[2] <= product;
        STEP_H4: h_powers[3] <= product;
        default: ;
      endcase
    end
  end

endmodule
