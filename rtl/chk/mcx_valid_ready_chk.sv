// Valid/ready handshake checker
module mcx_valid_ready_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_valid_known :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_n |-> !$isunknown(valid))
  else $error("valid is unknown out of reset");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_n |-> !$isunknown(ready))
  else $error("ready is unknown out of reset");

  // Sample rst_n in the antecedent too, because disable iff misses a reset that ends on this edge
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && valid && !ready |=> valid)
  else $error("valid dropped before ready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && valid && !ready |=> $stable(
      payload
  ))
  else $error("payload changed while valid waited for ready");

endmodule
