// Lease-end test checks
module mcx_sched_lease_near_chk
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input seq_t lease_end,
    input seq_t seq_now,
    input logic near
);

  localparam int unsigned NearK = LEASE_MARGIN + 1;

  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_near_is_subtraction :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid |-> near == (seq_t'(lease_end - seq_now) <= SEQ_W'(NearK)))
  else $error("split lease-end test differs from the subtraction");

endmodule
