// FIFO occupancy checker
module mcx_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [COUNT_WIDTH-1:0] count
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(count) <= DEPTH)
  else $error("count %0d above depth %0d", count, DEPTH);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(count) == DEPTH |-> !in_ready)
  else $error("ready for a push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count == '0 |-> !out_valid)
  else $error("valid for a pop while empty");

  // Skip the first cycle out of reset, whose past push and pop were sampled in reset
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> int'(count) == int'($past(
      count
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )))
  else $error("count %0d does not follow the pushes and pops", count);

endmodule
