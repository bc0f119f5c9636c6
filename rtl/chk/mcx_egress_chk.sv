// Egress checker

module mcx_egress_chk
  import mcx_pkg::*;
#(
    parameter int unsigned USER_W = NET_OUT_USER_W
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic  [    DATA_W-1:0] tdata,
    input logic  [BEAT_BYTES-1:0] tkeep,
    input logic                   tlast,
    input logic  [    USER_W-1:0] tuser,
    input logic                   tvalid,
    input logic                   tready,
    input logic                   release_valid,
    input logic                   release_ready,
    input page_t                  release_head,
    input logic                   link_valid,
    input logic                   link_ready,
    input page_t                  link_page,
    input logic                   free_valid,
    input logic                   free_ready,
    input page_t                  free_head
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic in_frame;

  mcx_valid_ready_chk #(
      .WIDTH(DATA_W + BEAT_BYTES + 1 + USER_W)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(tvalid),
      .ready(tready),
      .payload({tdata, tkeep, tlast, tuser})
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(page_t))
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .valid(release_valid),
      .ready(release_ready),
      .payload(release_head)
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(page_t))
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .valid(link_valid),
      .ready(link_ready),
      .payload(link_page)
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(page_t))
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .valid(free_valid),
      .ready(free_ready),
      .payload(free_head)
  );

  // Frame shape
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (tvalid && tready) begin
      in_frame <= !tlast;
    end
  end

  a_sof_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tvalid |-> tuser[USER_W-1] == !in_frame)
  else $error("start of frame flag on the wrong beat");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tvalid && !tlast |-> &tkeep)
  else $error("partial beat before the last");

  a_keep_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tvalid && tlast |-> tkeep[0] && (tkeep & (tkeep + 1'b1)) == '0)
  else $error("last beat keep not packed from byte 0");

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !tvalid && !release_ready)
  else $error("egress active in reset");

endmodule

bind mcx_egress mcx_egress_chk #(
    .USER_W(USER_W)
) u_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tdata(tdata),
    .tkeep(tkeep),
    .tlast(tlast),
    .tuser(tuser),
    .tvalid(tvalid),
    .tready(tready),
    .release_valid(release_in.valid),
    .release_ready(release_in.ready),
    .release_head(release_in.head),
    .link_valid(link.rd_valid),
    .link_ready(link.rd_ready),
    .link_page(link.rd_page),
    .free_valid(page_free.valid),
    .free_ready(page_free.ready),
    .free_head(page_free.head)
);
