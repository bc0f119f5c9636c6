// Lease hold checks
module mcx_sched_hold_chk
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    lease_fill_valid,
    input logic  [LEASE_HOLDS-1:0] hold_pick,
    input logic  [LEASE_HOLDS-1:0] hold_open,
    input slot_t                   hold_slot       [LEASE_HOLDS],
    input logic                    release_valid,
    input logic                    parked_valid,
    input logic                    splice_take,
    input logic                    append_valid,
    input logic                    r_valid,
    input logic                    r_apply,
    input logic                    r_outbound,
    input slot_t                   r_slot,
    input logic                    lease_wait
);

  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Find the open hold of the packet in the decision stage
  logic r_held;
  always_comb begin
    r_held = 1'b0;
    for (int h = 0; h < LEASE_HOLDS; h++) begin
      if (hold_open[h] && hold_slot[h] == r_slot) begin
        r_held = 1'b1;
      end
    end
  end

  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lease_fill_valid |-> hold_pick != '0)
  else $error("fill lease found no free hold");

  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_valid && !parked_valid |-> splice_take && !append_valid)
  else $error("answered hold list not spliced at once");

  a_held_not_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      r_valid && r_apply && r_outbound |-> !r_held)
  else $error("packet of a held fill reached the decision stage");

  c_hold_release :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_valid);

  c_lease_wait :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lease_wait);

endmodule
