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

  a_last_on_sixteenth_beat :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> last == beat_is_last)
  else $error("fill burst of an ID does not end on its sixteenth beat");

  a_done_queue_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_ready)
  else $error("completed fill with its queue full");

endmodule
