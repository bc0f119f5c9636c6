// Lease-end hold checks
module mcx_sched_park_chk
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic  [PARK_HOLDS-1:0] hold_valid,
    input slot_t                  hold_slot    [PARK_HOLDS],
    input logic                   decided_valid,
    input logic                   decided_park,
    input logic                   park_held,
    input logic                   park_parking,
    input logic                   park_room,
    input logic                   out_apply,
    input logic                   lease_wait,
    input logic                   issue_valid,
    input seq_t                   issue_seq,
    input seq_t                   lease_end,
    input logic                   parked_valid,
    input logic                   append_valid,
    input list_t                  append_list
);

  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Count the holds of each slot
  logic shared_slot;
  always_comb begin
    shared_slot = 1'b0;
    for (int a = 0; a < PARK_HOLDS; a++) begin
      for (int b = a + 1; b < PARK_HOLDS; b++) begin
        if (hold_valid[a] && hold_valid[b] && hold_slot[a] == hold_slot[b]) begin
          shared_slot = 1'b1;
        end
      end
    end
  end

  a_one_hold_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !shared_slot)
  else $error("two lease-end holds for one slot");

  a_no_number_at_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue_valid |-> issue_seq != lease_end)
  else $error("number issued at the end of the acknowledged lease");

  a_parking_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decided_valid && out_apply && park_parking |-> decided_park)
  else $error("packet passed the parked packets of its SA");

  a_first_park_has_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decided_valid && decided_park && !park_held |-> park_room)
  else $error("packet parked with no free hold");

  a_wait_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lease_wait |-> !park_room)
  else $error("decision stage waits for a lease with a hold free");

  a_parked_appended :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      parked_valid |-> append_valid && append_list >= list_t'(PARK_BASE))
  else $error("parked packet not put on its hold list");

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) decided_valid && decided_park);

  c_parking_follows :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decided_valid && decided_park && park_parking);

endmodule
