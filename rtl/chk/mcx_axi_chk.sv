// Checkers on the AXI4 master port

module mcx_axi_chk
  import mcx_pkg::*;
#(
    parameter int unsigned BURSTS = 8,
    parameter int unsigned OUTSTANDING_W = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  order_push,
    input logic                  order_push_ready,
    input logic                  read_error_taken,
    input logic                  mem_error
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int unsigned Ids = 1 << AXI_ID_W;
  localparam int unsigned BurstW = $clog2(BURSTS);
  localparam int unsigned PageBytes = 4096;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic r_take;
  logic b_take;
  logic [AXI_LEN_W-1:0] burst_len[BURSTS];
  logic [BurstW-1:0] burst_head;
  logic [BurstW-1:0] burst_tail;
  logic [BurstW:0] bursts_open;
  logic [AXI_LEN_W-1:0] w_beat;
  logic [OUTSTANDING_W-1:0] reads_open[Ids];
  logic [OUTSTANDING_W-1:0] writes_open[Ids];

  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign ar_take = arvalid && arready;
  assign r_take  = rvalid && rready;
  assign b_take  = bvalid && bready;

  // Handshakes
  mcx_valid_ready_chk #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + AXI_LEN_W)
  ) u_aw_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .payload({awid, awaddr, awlen})
  );

  mcx_valid_ready_chk #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1)
  ) u_w_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .payload({wdata, wstrb, wlast})
  );

  mcx_valid_ready_chk #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + AXI_LEN_W)
  ) u_ar_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .payload({arid, araddr, arlen})
  );

  // Accepted write bursts waiting for their data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_head <= '0;
      burst_tail <= '0;
      bursts_open <= '0;
      w_beat <= '0;
    end else begin
      if (aw_take) begin
        burst_len[burst_tail] <= awlen;
        burst_tail <= burst_tail + 1'b1;
      end
      if (w_take) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) begin
          burst_head <= burst_head + 1'b1;
        end
      end
      bursts_open <= bursts_open + (BurstW + 1)'(aw_take) - (BurstW + 1)'(w_take && wlast);
    end
  end

  // Outstanding transactions by ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Ids; i++) begin
        reads_open[i]  <= '0;
        writes_open[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Ids; i++) begin
        reads_open[i] <= reads_open[i] + OUTSTANDING_W'(ar_take && arid == AXI_ID_W'(i)) -
            OUTSTANDING_W'(r_take && rlast && rid == AXI_ID_W'(i));
        writes_open[i] <= writes_open[i] + OUTSTANDING_W'(aw_take && awid == AXI_ID_W'(i)) -
            OUTSTANDING_W'(b_take && bid == AXI_ID_W'(i));
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && wvalid |-> bursts_open != '0)
  else $error("W beat offered before its AW was accepted");

  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && wvalid |-> wlast == (w_beat == burst_len[burst_head]))
  else $error("W beat count differs from AWLEN+1");

  a_r_id_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && rvalid |-> reads_open[rid] != '0)
  else $error("R beat with ID %0d that has no read outstanding", rid);

  a_b_id_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && bvalid |-> writes_open[bid] != '0)
  else $error("B response with ID %0d that has no write outstanding", bid);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && arvalid |-> (araddr % PageBytes) + (arlen + 1) * AXI_STRB_W <= PageBytes)
  else $error("read burst crosses a 4 KiB boundary");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && awvalid |-> (awaddr % PageBytes) + (awlen + 1) * AXI_STRB_W <= PageBytes)
  else $error("write burst crosses a 4 KiB boundary");

  a_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && ((b_take && bresp != 2'b00) || read_error_taken) |=> mem_error)
  else $error("error response not reported for STATUS.MEM_ERROR");

  a_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && mem_error |-> $past(
      (b_take && bresp != 2'b00) || read_error_taken
  ))
  else $error("memory error reported without an error response");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && order_push |-> order_push_ready)
  else $error("write order FIFO overflow");

endmodule

bind mcx_axi_master mcx_axi_chk u_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid(m_axi_rid),
    .rlast(m_axi_rlast),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .order_push(order_push),
    .order_push_ready(order_push_ready),
    .read_error_taken(r_valid && r_ready && r_resp != 2'b00),
    .mem_error(mem_error)
);
