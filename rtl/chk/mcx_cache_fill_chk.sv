// Context fill buffer checker
module mcx_cache_fill_chk
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic last,
    input logic beat_is_last,
    input logic done_push,
    input logic done_ready
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_last_on_sixteenth_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> last == beat_is_last)
  else $error("fill burst of an ID does not end on its sixteenth beat");

  a_done_queue_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done_push |-> done_ready)
  else $error("completed fill with its queue full");

endmodule
