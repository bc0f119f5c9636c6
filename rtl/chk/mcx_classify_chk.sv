// Classifier checker

module mcx_classify_chk
  import mcx_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    in_ready,
    input logic    in_fire,
    input logic    out_fire,
    input logic    event_push,
    input logic    event_room,
    input logic    event_lost,
    input logic    held_valid,
    input action_e action,
    input logic    null_sa
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  int unsigned in_flight;

  // Packets inside: the input register and the two slice entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(in_fire) - int'(out_fire);
    end
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n ##1 !rst_n |-> !in_ready)
  else $error("stored packet ready while in reset");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_flight <= 3)
  else $error("%0d packets inside the classifier", in_flight);

  a_lost_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_push && !event_room |=> event_lost)
  else $error("dropped event not reported");

  a_lost_only_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_lost |-> $past(
      event_push && !event_room
  ))
  else $error("event loss reported without a drop");

  a_null_sa_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_valid && null_sa |-> action != ACTION_APPLY)
  else $error("null SA packet applied");

  c_event_lost :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_lost);

endmodule

bind mcx_classify mcx_classify_chk u_classify_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_ready(s_stored.ready),
    .in_fire(s_stored.valid && s_stored.ready),
    .out_fire(m_desc.valid && m_desc.ready),
    .event_push(event_push),
    .event_room(event_room),
    .event_lost(event_lost),
    .held_valid(held_valid),
    .action(verdict.action),
    .null_sa(null_sa)
);
