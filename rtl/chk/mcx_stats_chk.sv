// Statistics checker

module mcx_stats_chk
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic life_req_valid,
    input logic life_resp_valid,
    input logic life_write_valid,
    input logic wb_go,
    input logic fill_go,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic rd_resp_valid,
    input logic wb_resp_valid,
    input logic event_valid,
    input logic event_ready,
    input event_type_e event_kind,
    input logic [31:0] event_count,
    input logic ready
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_life_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && life_req_valid |=> life_resp_valid)
  else $error("lifetime read not answered on the next cycle");

  a_life_no_extra_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && !life_req_valid |=> !life_resp_valid)
  else $error("lifetime answer without a read");

  // Dispatch owns both ports of the outbound array whenever it uses them
  a_wb_yields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(wb_go && life_req_valid))
  else $error("write-back read took the port from dispatch");

  // A taken clear of SA_UPDATE or fill is held in the unit until it reaches the array
  a_one_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_go |=> !fill_go)
  else $error("fill taken while the last clear was still held");

  a_rd_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && rd_req_valid && rd_req_ready |=>
      rd_resp_valid)
  else $error("STATS_READ not answered on the next cycle");

  a_wb_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && wb_go |=> wb_resp_valid)
  else $error("write-back read not answered on the next cycle");

  a_no_traffic_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !ready |-> !rd_req_ready)
  else $error("STATS_READ accepted before the counters were cleared");

  a_summary_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_valid && event_kind == EVT_DROP_SUMMARY |-> event_count != '0)
  else $error("empty drop summary");

  mcx_valid_ready_chk #(
      .WIDTH(8 + 32)
  ) u_event_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (event_valid),
      .ready  (event_ready),
      .payload({event_kind, event_count})
  );

endmodule
