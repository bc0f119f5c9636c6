// ESP framer checker

module mcx_esp_chk
  import mcx_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 8,
    parameter int unsigned JOB_W = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [        JOB_W:0] in_pointer,
    input logic       [        JOB_W:0] write_pointer,
    input logic       [        JOB_W:0] feed_pointer,
    input logic                         prefix_valid,
    input logic                         prefix_ready,
    input logic       [            7:0] rd_req_valid,
    input logic       [            7:0] rd_req_ack,
    input logic                         link_rd_valid,
    input logic                         link_rd_ready,
    input page_t                        link_rd_page,
    input logic                         wr_valid,
    input logic                         wr_ready,
    input logic       [CELL_W+PAGE_W:0] wr_payload,
    input logic                         done_valid,
    input logic                         done_ready,
    input lane_done_t                   done
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [JOB_W:0] occupancy;
  assign occupancy = in_pointer - write_pointer;

  // Job table bounds
  a_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) occupancy <= (JOB_W + 1)'(JOB_DEPTH))
  else $error("job table holds more than its depth");

  a_feed_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) feed_pointer - write_pointer <= occupancy)
  else $error("output feed ran past the accepted jobs");

  // Prefix data only while a job is at the feed
  a_prefix_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      prefix_valid && prefix_ready |-> feed_pointer != in_pointer)
  else $error("prefix taken with no job at the feed");

  // An acknowledged read slot is dropped in the next cycle
  for (genvar s = 0; s < 8; s++) begin : g_slot
    a_slot_dropped :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_req_ack[s] |=> !rd_req_valid[s])
    else $error("read slot %0d still offered after its acknowledgement", s);
  end

  // Handshakes the lane drives
  mcx_valid_ready_chk #(
      .WIDTH(PAGE_W)
  ) u_link_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (link_rd_valid),
      .ready  (link_rd_ready),
      .payload(link_rd_page)
  );

  mcx_valid_ready_chk #(
      .WIDTH(CELL_W + PAGE_W + 1)
  ) u_write_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .payload(wr_payload)
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(lane_done_t))
  ) u_done_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (done_valid),
      .ready  (done_ready),
      .payload(done)
  );

endmodule

bind mcx_esp_frame mcx_esp_chk #(
    .JOB_DEPTH(JOB_DEPTH),
    .JOB_W    (JOB_W)
) u_esp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_pointer   (in_pointer),
    .write_pointer(write_pointer),
    .feed_pointer (feed_pointer),
    .prefix_valid (prefix_valid),
    .prefix_ready (prefix_ready),
    .rd_req_valid (rd.req_valid),
    .rd_req_ack   (rd.req_ack),
    .link_rd_valid(link.rd_valid),
    .link_rd_ready(link.rd_ready),
    .link_rd_page (link.rd_page),
    .wr_valid     (wr.valid),
    .wr_ready     (wr.ready),
    .wr_payload   ({wr.page, wr.cell_sel, wr.data}),
    .done_valid   (lane_done.done_valid),
    .done_ready   (lane_done.done_ready),
    .done         (lane_done.done)
);
