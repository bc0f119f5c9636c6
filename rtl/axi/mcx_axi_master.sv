// AXI4 master shared by the memory clients

module mcx_axi_master
  import mcx_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    mcx_mem_rd_if.server fill_rd,
    mcx_mem_rd_if.server cmd_rd,

    // Write clients
    mcx_mem_wr_if.server wb_wr,
    mcx_mem_wr_if.server cmd_wr,
    mcx_mem_wr_if.server event_wr,
    mcx_mem_wr_if.server lease_wr,

    // Error response seen, for STATUS.MEM_ERROR
    output logic mem_error,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  localparam int unsigned ReadClients = 2;
  localparam int unsigned ReadClientWidth = 1;
  localparam int unsigned WriteClients = 4;
  localparam int unsigned WriteClientWidth = 2;
  localparam logic [2:0] SizeFullBeat = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned OrderWidth = WriteClientWidth + AXI_LEN_W;
  localparam int unsigned OrderCountWidth = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned ReadBeatWidth = AXI_ID_W + AXI_DATA_W + 2 + 1;

  // Write IDs are the client codes, so a write response names its client in any build
  localparam mem_client_e WriteCodes[WriteClients] = '{
      MEM_CLIENT_WB,
      MEM_CLIENT_CMD,
      MEM_CLIENT_EVENT,
      MEM_CLIENT_LEASE
  };

  // Flattened client ports
  logic [ReadClients-1:0] rd_req_valid;
  logic [ReadClients-1:0] rd_req_ready;
  logic [ReadClients-1:0][AXI_ADDR_W-1:0] rd_req_addr;
  logic [ReadClients-1:0][AXI_LEN_W-1:0] rd_req_beats;
  logic [ReadClients-1:0][MSHR_W-1:0] rd_req_id;
  logic [ReadClients-1:0] rd_resp_valid;
  logic [ReadClients-1:0] rd_resp_ready;

  logic [WriteClients-1:0] wr_req_valid;
  logic [WriteClients-1:0] wr_req_ready;
  logic [WriteClients-1:0][AXI_ADDR_W-1:0] wr_req_addr;
  logic [WriteClients-1:0][AXI_LEN_W-1:0] wr_req_beats;
  logic [WriteClients-1:0] wr_data_valid;
  logic [WriteClients-1:0] wr_data_ready;
  logic [WriteClients-1:0][AXI_DATA_W-1:0] wr_data;
  logic [WriteClients-1:0][AXI_STRB_W-1:0] wr_data_strb;
  logic [WriteClients-1:0] wr_done_valid;
  logic wr_done_error;

  // Read arbitration
  logic [ReadClients-1:0] ar_grant;
  logic [ReadClientWidth-1:0] ar_index;
  logic ar_load;

  // Write arbitration and data order
  logic [WriteClients-1:0] aw_grant;
  logic [WriteClientWidth-1:0] aw_index;
  logic [WriteClientWidth-1:0] aw_client;
  logic aw_room;
  logic aw_load;
  logic order_push;
  // Read only by the bound checker, because the room test at the grant already guarantees it
  /* verilator lint_off UNUSEDSIGNAL */
  logic order_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_valid;
  logic order_pop;
  logic [OrderWidth-1:0] order_head;
  logic [OrderCountWidth-1:0] order_count;
  logic [WriteClientWidth-1:0] w_client;
  logic [AXI_LEN_W-1:0] w_len;
  logic [AXI_LEN_W-1:0] w_beat;
  logic w_load;

  // Read data
  logic r_valid;
  logic r_ready;
  logic r_slice_ready;
  logic [AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic [ReadClientWidth-1:0] r_client;

  // Gather the client ports
  assign rd_req_valid = {cmd_rd.req_valid, fill_rd.req_valid};
  assign rd_req_addr = {cmd_rd.req_addr, fill_rd.req_addr};
  assign rd_req_beats = {cmd_rd.req_beats, fill_rd.req_beats};
  assign rd_req_id = {cmd_rd.req_id, fill_rd.req_id};
  assign rd_resp_ready = {cmd_rd.resp_ready, fill_rd.resp_ready};
  assign fill_rd.req_ready = rd_req_ready[0];
  assign cmd_rd.req_ready = rd_req_ready[1];

  assign wr_req_valid = {lease_wr.req_valid, event_wr.req_valid, cmd_wr.req_valid, wb_wr.req_valid};
  assign wr_req_addr = {lease_wr.req_addr, event_wr.req_addr, cmd_wr.req_addr, wb_wr.req_addr};
  assign wr_req_beats = {lease_wr.req_beats, event_wr.req_beats, cmd_wr.req_beats, wb_wr.req_beats};
  assign wr_data_valid = {
    lease_wr.data_valid, event_wr.data_valid, cmd_wr.data_valid, wb_wr.data_valid
  };
  assign wr_data = {lease_wr.data, event_wr.data, cmd_wr.data, wb_wr.data};
  assign wr_data_strb = {lease_wr.data_strb, event_wr.data_strb, cmd_wr.data_strb, wb_wr.data_strb};
  assign {lease_wr.req_ready, event_wr.req_ready, cmd_wr.req_ready, wb_wr.req_ready} = wr_req_ready;
  assign {lease_wr.data_ready, event_wr.data_ready, cmd_wr.data_ready, wb_wr.data_ready} =
      wr_data_ready;
  assign {lease_wr.done_valid, event_wr.done_valid, cmd_wr.done_valid, wb_wr.done_valid} =
      wr_done_valid;
  assign wb_wr.done_error = wr_done_error;
  assign cmd_wr.done_error = wr_done_error;
  assign event_wr.done_error = wr_done_error;
  assign lease_wr.done_error = wr_done_error;

  // Read address: one request a cycle into the AR register
  mcx_arb_rr #(
      .N(ReadClients)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rd_req_valid),
      .advance    (ar_load),
      .grant      (ar_grant),
      .grant_index(ar_index)
  );

  assign ar_load = |rd_req_valid && (!m_axi_arvalid || m_axi_arready);
  assign rd_req_ready = ar_load ? ar_grant : '0;
  assign m_axi_arsize = SizeFullBeat;
  assign m_axi_arburst = BurstIncr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_arid   <= {ar_index, rd_req_id[ar_index]};
      m_axi_araddr <= rd_req_addr[ar_index];
      m_axi_arlen  <= rd_req_beats[ar_index] - 1'b1;
    end
  end

  // Read data: registered, then routed by the client bits of the ID
  mcx_reg_slice #(
      .WIDTH(ReadBeatWidth)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (r_slice_ready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data ({r_id, r_data, r_resp, r_last})
  );

  assign m_axi_rready = rst_n && r_slice_ready;
  assign r_client = r_id[AXI_ID_W-1-:ReadClientWidth];
  assign r_ready = !r_valid || rd_resp_ready[r_client];

  always_comb begin
    rd_resp_valid = '0;
    rd_resp_valid[r_client] = r_valid;
  end

  assign fill_rd.resp_valid = rd_resp_valid[0];
  assign cmd_rd.resp_valid = rd_resp_valid[1];
  assign fill_rd.resp_data = r_data;
  assign cmd_rd.resp_data = r_data;
  assign fill_rd.resp_last = r_last;
  assign cmd_rd.resp_last = r_last;
  assign fill_rd.resp_error = |r_resp;
  assign cmd_rd.resp_error = |r_resp;
  assign fill_rd.resp_id = r_id[MSHR_W-1:0];
  assign cmd_rd.resp_id = r_id[MSHR_W-1:0];

  // Write address: a burst is granted only while its data order entry is sure to fit
  mcx_arb_rr #(
      .N(WriteClients)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wr_req_valid),
      .advance    (aw_load),
      .grant      (aw_grant),
      .grant_index(aw_index)
  );

  assign aw_room = OrderCountWidth'(order_count) + OrderCountWidth'(m_axi_awvalid) <
      OrderCountWidth'(ORDER_DEPTH);
  assign aw_load = |wr_req_valid && aw_room && (!m_axi_awvalid || m_axi_awready);
  assign wr_req_ready = aw_load ? aw_grant : '0;
  assign m_axi_awsize = SizeFullBeat;
  assign m_axi_awburst = BurstIncr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
    end else if (aw_load) begin
      m_axi_awvalid <= 1'b1;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awid <= AXI_ID_W'(WriteCodes[aw_index]);
      m_axi_awaddr <= wr_req_addr[aw_index];
      m_axi_awlen <= wr_req_beats[aw_index] - 1'b1;
      aw_client <= aw_index;
    end
  end

  // Data order: W beats of a burst are offered only after its AW has been accepted
  assign order_push = m_axi_awvalid && m_axi_awready;

  mcx_fifo #(
      .WIDTH(OrderWidth),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_push_ready),
      .in_data  ({aw_client, m_axi_awlen}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  assign {w_client, w_len} = order_head;
  assign w_load = order_valid && wr_data_valid[w_client] && (!m_axi_wvalid || m_axi_wready);
  assign order_pop = w_load && w_beat == w_len;

  always_comb begin
    wr_data_ready = '0;
    wr_data_ready[w_client] = w_load;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      w_beat <= '0;
    end else begin
      if (w_load) begin
        m_axi_wvalid <= 1'b1;
        w_beat <= order_pop ? '0 : w_beat + 1'b1;
      end else if (m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wdata <= wr_data[w_client];
      m_axi_wstrb <= wr_data_strb[w_client];
      m_axi_wlast <= order_pop;
    end
  end

  // Write responses, always accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      wr_done_valid <= '0;
      mem_error <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      for (int c = 0; c < WriteClients; c++) begin
        wr_done_valid[c] <= m_axi_bvalid && m_axi_bready && m_axi_bid == AXI_ID_W'(WriteCodes[c]);
      end
      mem_error <= (m_axi_bvalid && m_axi_bready && |m_axi_bresp) || (r_valid && r_ready && |r_resp);
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      wr_done_error <= |m_axi_bresp;
    end
  end

endmodule
