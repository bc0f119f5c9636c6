// Checkers on the ChaCha20 block generator

module mcx_chacha_gen_chk
  import mcx_chacha_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic                        in_ready,
    input logic [    CHACHA_KEY_W-1:0] in_key,
    input logic [  CHACHA_NONCE_W-1:0] in_nonce,
    input logic [CHACHA_COUNTER_W-1:0] in_counter,
    input logic [          SIDE_W-1:0] in_side,

    input logic              out_valid,
    input logic [SIDE_W-1:0] out_side,

    input logic request_valid,
    input logic recirculate
);

  localparam int unsigned LATENCY = CHACHA_GEN_LATENCY;

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Keep the requests of the last LATENCY cycles, the newest in bit 0
  logic [LATENCY-1:0]             taken_history;
  logic [LATENCY-1:0][SIDE_W-1:0] side_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_history <= '0;
    end else begin
      taken_history <= {taken_history[LATENCY-2:0], in_valid && in_ready};
    end
  end

  always_ff @(posedge clk) begin
    side_history <= {side_history[LATENCY-2:0], in_side};
  end

  // Requests
  mcx_valid_ready_chk #(
      .WIDTH(CHACHA_KEY_W + CHACHA_NONCE_W + CHACHA_COUNTER_W + SIDE_W)
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_key, in_nonce, in_counter, in_side})
  );

  // Ports in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !in_ready && !out_valid)
  else $error("the generator offers a transfer in reset");

  // Fixed latency, in request order, and nothing from before a reset
  a_block_on_time :
  assert property (@(posedge clk) disable iff (!reset_seen)
      rst_n |-> out_valid == taken_history[LATENCY-1])
  else $error("out_valid %0b where a block is due %0b", out_valid, taken_history[LATENCY-1]);

  a_block_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen)
      rst_n && out_valid |-> out_side == side_history[LATENCY-1])
  else $error("block of side %0d out where side %0d is due", out_side, side_history[LATENCY-1]);

  // A returning block and a new request never meet at the head of the stages
  a_head_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(request_valid && recirculate))
  else $error("a request meets a block on its second pass");

endmodule

bind mcx_chacha_gen mcx_chacha_gen_chk #(
    .SIDE_W(SIDE_W)
) u_chacha_gen_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_key       (in_key),
    .in_nonce     (in_nonce),
    .in_counter   (in_counter),
    .in_side      (in_side),
    .out_valid    (out_valid),
    .out_side     (out_side),
    .request_valid(request_valid),
    .recirculate  (recirculate)
);
