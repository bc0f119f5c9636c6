// Blocked SA store checker
module mcx_cache_blocked_chk
  import mcx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] count,
    input logic [2:0] adds,
    input logic [1:0] push_count,
    input logic       pop,
    input logic       clear_valid,
    input logic       busy,
    input logic       take,
    input logic       miss_blocked,
    input logic       miss_alloc
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 3'(count) - 3'(pop) + 3'(push_count) <= 3'd4)
  else $error("blocked SA update with the update queue full");

  a_one_add :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clear_valid |-> adds == '0 ||
      (adds == 3'd1 && pop))
  else $error("second SA_ADD clear while one is still queued");

  a_port_free_for_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> !busy)
  else $error("read stage takes an item while the blocked store holds its read port");

  a_blocked_miss_no_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) miss_blocked |-> !miss_alloc)
  else $error("miss of a blocked SA allocated a fill");

endmodule
