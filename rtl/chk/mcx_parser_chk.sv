// Parser checker

module mcx_parser_chk #(
    parameter int unsigned RESULT_DEPTH = 32,
    parameter int unsigned OWED_W = 6
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_ready,
    input logic                                end_event,
    input logic                                end_push,
    input logic                                end_ready,
    input logic                                hdr_valid,
    input logic                                hdr_ready,
    input logic                                final_valid,
    input mcx_pkg::parse_result_t              final_result,
    input logic                                result_ready,
    input logic                                pair_ready,
    input logic                                pair_launched,
    input logic                                hdr_head_valid,
    input logic                                result_pop,
    input logic                   [OWED_W-1:0] owed
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n ##1 !rst_n |-> !in_ready)
  else $error("ingress ready while in reset");

  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) end_push |-> end_ready)
  else $error("frame end record pushed into a full queue");

  a_hdr_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hdr_valid |-> hdr_ready)
  else $error("header result pushed into a full queue");

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) final_valid |-> result_ready)
  else $error("parse result pushed into a full queue");

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(owed) <= RESULT_DEPTH)
  else $error("more results owed than the result queue holds");

  // One result per ended frame, and a frame that never launched has no header result
  a_owed_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> int'(owed) == int'($past(
      owed
  )) + int'($past(
      end_event
  )) - int'($past(
      result_pop
  )))
  else $error("results owed do not follow frame ends and results");

  a_no_stray_header :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pair_ready && !pair_launched |-> !hdr_head_valid)
  else $error("header result waiting beside a frame that never launched one");

  // Insert between the rewritten next header field and the upper layer
  a_insert_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      final_valid && final_result.reason == mcx_pkg::INGRESS_OK &&
      final_result.l3 != mcx_pkg::L3_NONE |->
      final_result.next_header_offset < final_result.insert_offset &&
      final_result.insert_offset <= final_result.l4_offset)
  else $error("insert point outside the next header field and the upper layer");

  c_abort_pair :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) pair_ready && !pair_launched);

endmodule

bind mcx_parser mcx_parser_chk #(
    .RESULT_DEPTH(RESULT_DEPTH),
    .OWED_W(OwedWidth)
) u_parser_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_ready(in_slice_ready && in_allowed),
    .end_event(end_event),
    .end_push(end_push),
    .end_ready(end_ready),
    .hdr_valid(hdr_valid),
    .hdr_ready(hdr_ready),
    .final_valid(final_valid),
    .final_result(parse_out.result),
    .result_ready(result_ready),
    .pair_ready(pair_ready),
    .pair_launched(end_head.launched),
    .hdr_head_valid(hdr_head_valid),
    .result_pop(result_pop),
    .owed(owed)
);
