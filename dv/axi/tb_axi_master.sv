// AXI4 master testbench

module tb_axi_master;
  import mcx_pkg::*;

  localparam int unsigned READ_CLIENTS = 2;
  localparam int unsigned WRITE_CLIENTS = 4;
  localparam int unsigned IDS = 1 << MSHR_W;
  localparam int unsigned MAX_BEATS = 16;
  localparam logic [AXI_ADDR_W-1:0] READ_REGION = 64'h0000_0010_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] WRITE_REGION = 64'h0000_0020_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] CLIENT_SPAN = 64'h0000_0000_1000_0000;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic                  error;
  } request_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    logic                  error;
  } write_t;

  logic clk;
  logic rst_n;
  logic mem_error;
  int unsigned cycle;
  int unsigned watchdog;
  int unsigned errors;
  int unsigned requests_per_client;
  string scenario;

  // Read client state
  request_t read_open[READ_CLIENTS][IDS];
  logic read_busy[READ_CLIENTS][IDS];
  int unsigned read_beat[READ_CLIENTS][IDS];
  int unsigned reads_issued[READ_CLIENTS];
  int unsigned reads_done[READ_CLIENTS];
  int unsigned error_responses;
  int unsigned mem_error_pulses;

  // Write client state
  write_t write_queue[WRITE_CLIENTS][$];
  write_t write_data[WRITE_CLIENTS][$];
  write_t write_wait[WRITE_CLIENTS][$];
  int unsigned writes_issued[WRITE_CLIENTS];
  int unsigned writes_done[WRITE_CLIENTS];
  int unsigned write_errors[WRITE_CLIENTS];
  logic [AXI_DATA_W-1:0] expected_lines[logic [AXI_ADDR_W-1:0]];
  logic [AXI_ADDR_W-1:0] next_write_addr[WRITE_CLIENTS];

  mcx_mem_rd_if fill_rd ();
  mcx_mem_rd_if cmd_rd ();
  mcx_mem_wr_if wb_wr ();
  mcx_mem_wr_if cmd_wr ();
  mcx_mem_wr_if event_wr ();
  mcx_mem_wr_if lease_wr ();

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  mcx_axi_master dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_rd      (fill_rd),
      .cmd_rd       (cmd_rd),
      .wb_wr        (wb_wr),
      .cmd_wr       (cmd_wr),
      .event_wr     (event_wr),
      .lease_wr     (lease_wr),
      .mem_error    (mem_error),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  tb_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void finish_test();
    if (errors == 0) begin
      $display("TEST PASSED: %s, %0d reads, %0d writes", scenario, reads_done[0] + reads_done[1],
               writes_done[0] + writes_done[1] + writes_done[2] + writes_done[3]);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", scenario, errors);
      $fatal(1, "%0d errors", errors);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog) begin
      fail("watchdog");
      finish_test();
    end
  end

  // Burst inside one 4 KiB page
  function automatic request_t draw_read(int client);
    request_t request;
    request.beats = $urandom_range(MAX_BEATS, 1);
    request.addr = READ_REGION + CLIENT_SPAN * client + 64'h1000 * $urandom_range(255) +
        64 * $urandom_range(64 - request.beats);
    request.error = mem.in_error(request.addr, request.beats);
    return request;
  endfunction

  // Client port views, indexed like the master's own read clients
  logic [READ_CLIENTS-1:0] rd_req_valid;
  logic [READ_CLIENTS-1:0][AXI_ADDR_W-1:0] rd_req_addr;
  logic [READ_CLIENTS-1:0][AXI_LEN_W-1:0] rd_req_beats;
  logic [READ_CLIENTS-1:0][MSHR_W-1:0] rd_req_id;
  logic [READ_CLIENTS-1:0] rd_resp_ready;

  assign fill_rd.req_valid = rd_req_valid[0];
  assign fill_rd.req_addr = rd_req_addr[0];
  assign fill_rd.req_beats = rd_req_beats[0];
  assign fill_rd.req_id = rd_req_id[0];
  assign fill_rd.resp_ready = rd_resp_ready[0];
  assign cmd_rd.req_valid = rd_req_valid[1];
  assign cmd_rd.req_addr = rd_req_addr[1];
  assign cmd_rd.req_beats = rd_req_beats[1];
  assign cmd_rd.req_id = rd_req_id[1];
  assign cmd_rd.resp_ready = rd_resp_ready[1];

  logic [WRITE_CLIENTS-1:0] wr_req_valid;
  logic [WRITE_CLIENTS-1:0][AXI_ADDR_W-1:0] wr_req_addr;
  logic [WRITE_CLIENTS-1:0][AXI_LEN_W-1:0] wr_req_beats;
  logic [WRITE_CLIENTS-1:0] wr_data_valid;
  logic [WRITE_CLIENTS-1:0][AXI_DATA_W-1:0] wr_data;
  logic [WRITE_CLIENTS-1:0][AXI_STRB_W-1:0] wr_data_strb;
  logic [WRITE_CLIENTS-1:0] wr_data_last;
  logic [WRITE_CLIENTS-1:0] wr_req_ready;
  logic [WRITE_CLIENTS-1:0] wr_data_ready;
  logic [WRITE_CLIENTS-1:0] wr_done_valid;
  logic [WRITE_CLIENTS-1:0] wr_done_error;

  assign {lease_wr.req_valid, event_wr.req_valid, cmd_wr.req_valid, wb_wr.req_valid} = wr_req_valid;
  assign {lease_wr.req_addr, event_wr.req_addr, cmd_wr.req_addr, wb_wr.req_addr} = wr_req_addr;
  assign {lease_wr.req_beats, event_wr.req_beats, cmd_wr.req_beats, wb_wr.req_beats} = wr_req_beats;
  assign {lease_wr.data_valid, event_wr.data_valid, cmd_wr.data_valid, wb_wr.data_valid} =
      wr_data_valid;
  assign {lease_wr.data, event_wr.data, cmd_wr.data, wb_wr.data} = wr_data;
  assign {lease_wr.data_strb, event_wr.data_strb, cmd_wr.data_strb, wb_wr.data_strb} = wr_data_strb;
  assign {lease_wr.data_last, event_wr.data_last, cmd_wr.data_last, wb_wr.data_last} = wr_data_last;
  assign wr_req_ready = {lease_wr.req_ready, event_wr.req_ready, cmd_wr.req_ready, wb_wr.req_ready};
  assign wr_data_ready = {
    lease_wr.data_ready, event_wr.data_ready, cmd_wr.data_ready, wb_wr.data_ready
  };
  assign wr_done_valid = {
    lease_wr.done_valid, event_wr.done_valid, cmd_wr.done_valid, wb_wr.done_valid
  };
  assign wr_done_error = {
    lease_wr.done_error, event_wr.done_error, cmd_wr.done_error, wb_wr.done_error
  };

  // Clear every client, as a reset of the engine would
  task automatic reset_clients();
    for (int c = 0; c < READ_CLIENTS; c++) begin
      rd_req_valid[c]  <= 1'b0;
      rd_resp_ready[c] <= 1'b0;
      for (int i = 0; i < IDS; i++) begin
        read_busy[c][i] = 1'b0;
        read_beat[c][i] = 0;
      end
    end
    for (int c = 0; c < WRITE_CLIENTS; c++) begin
      wr_req_valid[c]  <= 1'b0;
      wr_data_valid[c] <= 1'b0;
      write_queue[c].delete();
      write_data[c].delete();
      write_wait[c].delete();
    end
  endtask

  // Read client: random IDs, random response backpressure
  task automatic read_client(int c, int unsigned count);
    int unsigned issued = 0;
    while (issued < count) begin
      int id = $urandom_range(IDS - 1);
      @(posedge clk);
      if (!rst_n) return;
      if (read_busy[c][id] || $urandom_range(3) == 0) continue;
      read_open[c][id] = draw_read(c);
      read_busy[c][id] = 1'b1;
      read_beat[c][id] = 0;
      rd_req_valid[c] <= 1'b1;
      rd_req_addr[c] <= read_open[c][id].addr;
      rd_req_beats[c] <= AXI_LEN_W'(read_open[c][id].beats);
      rd_req_id[c] <= MSHR_W'(id);
      do
      @(posedge clk);
      while (rst_n && !(rd_req_valid[c] && (c == 0 ? fill_rd.req_ready : cmd_rd.req_ready)));
      rd_req_valid[c] <= 1'b0;
      if (!rst_n) return;
      issued++;
      reads_issued[c]++;
    end
  endtask

  // Read responses checked beat by beat against the memory image
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < READ_CLIENTS; c++) begin
        automatic logic valid = c == 0 ? fill_rd.resp_valid : cmd_rd.resp_valid;
        automatic int id = c == 0 ? int'(fill_rd.resp_id) : int'(cmd_rd.resp_id);
        automatic logic [AXI_DATA_W-1:0] data = c == 0 ? fill_rd.resp_data : cmd_rd.resp_data;
        automatic logic last = c == 0 ? fill_rd.resp_last : cmd_rd.resp_last;
        automatic logic error = c == 0 ? fill_rd.resp_error : cmd_rd.resp_error;
        if (valid && rd_resp_ready[c]) begin
          if (!read_busy[c][id]) begin
            fail($sformatf("client %0d: response for idle ID %0d", c, id));
          end else begin
            automatic request_t request = read_open[c][id];
            automatic int unsigned beat = read_beat[c][id];
            if (!error && data !== mem.peek(request.addr + 64 * beat)) begin
              fail($sformatf("client %0d ID %0d beat %0d: wrong data", c, id, beat));
            end
            if (error != request.error) begin
              fail($sformatf(
                   "client %0d ID %0d: error flag %0d, expected %0d", c, id, error, request.error));
            end
            if (error) error_responses++;
            if (last != (beat + 1 == request.beats)) begin
              fail($sformatf(
                   "client %0d ID %0d: last on beat %0d of %0d", c, id, beat, request.beats));
            end
            read_beat[c][id] = beat + 1;
            if (last) begin
              read_busy[c][id] = 1'b0;
              reads_done[c]++;
            end
          end
        end
        rd_resp_ready[c] <= $urandom_range(3) != 0;
      end
    end
  end

  // Write client: requests and data run independently, data may lead its request
  task automatic write_client(int c, int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      write_t write;
      int unsigned beats = c == 2 ? 2 : $urandom_range(MAX_BEATS, 1);
      write.addr = next_write_addr[c];
      next_write_addr[c] += 64'h1000;
      write.error = mem.in_error(write.addr, beats);
      for (int b = 0; b < beats; b++) begin
        write.data.push_back(tb_common_pkg::random_word#(AXI_DATA_W)::draw());
        write.strb.push_back($urandom_range(3
                             ) == 0 ? tb_common_pkg::random_word#(AXI_STRB_W)::draw() : '1);
      end
      write_queue[c].push_back(write);
      write_data[c].push_back(write);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < WRITE_CLIENTS; c++) begin
        // Request side
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          write_wait[c].push_back(write_queue[c].pop_front());
          writes_issued[c]++;
          wr_req_valid[c] <= 1'b0;
        end else if (!wr_req_valid[c] && write_queue[c].size() > 0 && $urandom_range(2) == 0) begin
          wr_req_valid[c] <= 1'b1;
          wr_req_addr[c]  <= write_queue[c][0].addr;
          wr_req_beats[c] <= AXI_LEN_W'(write_queue[c][0].data.size());
        end

        // Data side
        if (wr_data_valid[c] && wr_data_ready[c]) begin
          logic [AXI_ADDR_W-1:0] address;
          logic [AXI_DATA_W-1:0] line;
          address = write_data[c][0].addr;
          line = expected_lines.exists(address) ? expected_lines[address] : mem.peek(address);
          for (int b = 0; b < AXI_STRB_W; b++) begin
            if (write_data[c][0].strb[0][b]) line[8*b+:8] = write_data[c][0].data[0][8*b+:8];
          end
          if (!write_data[c][0].error) expected_lines[address] = line;
          void'(write_data[c][0].data.pop_front());
          void'(write_data[c][0].strb.pop_front());
          write_data[c][0].addr += 64;
          if (write_data[c][0].data.size() == 0) void'(write_data[c].pop_front());
          wr_data_valid[c] <= 1'b0;
        end else if (write_data[c].size() > 0 && $urandom_range(3) != 0) begin
          wr_data_valid[c] <= 1'b1;
          wr_data[c] <= write_data[c][0].data[0];
          wr_data_strb[c] <= write_data[c][0].strb[0];
          wr_data_last[c] <= write_data[c][0].data.size() == 1;
        end

        // Responses in request order
        if (wr_done_valid[c]) begin
          if (write_wait[c].size() == 0) begin
            fail($sformatf("write client %0d: response with nothing outstanding", c));
          end else begin
            automatic write_t done = write_wait[c].pop_front();
            if (wr_done_error[c] != done.error) begin
              fail($sformatf(
                   "write client %0d: error flag %0d, expected %0d", c, wr_done_error[c], done.error
                   ));
            end
            if (wr_done_error[c]) begin
              error_responses++;
              write_errors[c]++;
            end
            writes_done[c]++;
          end
        end
      end
      if (mem_error) mem_error_pulses++;
    end
  end

  // The error output pulses in the cycle after each write response or read beat with an error
  logic error_due;
  always @(posedge clk) begin
    if (rst_n && mem_error != error_due) begin
      fail($sformatf("error output %0d, expected %0d", mem_error, error_due));
    end
    error_due <= rst_n && ((bvalid && bready && bresp != 2'b00) ||
                           (fill_rd.resp_valid && rd_resp_ready[0] && fill_rd.resp_error) ||
                           (cmd_rd.resp_valid && rd_resp_ready[1] && cmd_rd.resp_error));
  end

  function automatic int unsigned total_done();
    int unsigned total = 0;
    for (int c = 0; c < READ_CLIENTS; c++) total += reads_done[c];
    for (int c = 0; c < WRITE_CLIENTS; c++) total += writes_done[c];
    return total;
  endfunction

  task automatic run_phase(int unsigned count);
    int unsigned target;
    target = total_done() + READ_CLIENTS * count + WRITE_CLIENTS * count;
    for (int c = 0; c < WRITE_CLIENTS; c++) write_client(c, count);
    fork
      read_client(0, count);
      read_client(1, count);
    join
    while (total_done() < target) @(posedge clk);
    $display("cycle %0d: phase done, %0d transfers", cycle, total_done());
  endtask

  task automatic check_memory();
    foreach (expected_lines[address]) begin
      if (mem.peek(address) !== expected_lines[address]) begin
        fail($sformatf("memory at %h differs from the writes", address));
      end
    end
    if (mem.format_errors != 0) fail($sformatf("%0d burst format errors", mem.format_errors));
  endtask

  // Reset at a random point with traffic outstanding, then run clean traffic
  task automatic reset_in_traffic(int unsigned count);
    for (int c = 0; c < WRITE_CLIENTS; c++) write_client(c, count);
    fork
      read_client(0, count);
      read_client(1, count);
      begin
        repeat ($urandom_range(3000, 300)) @(posedge clk);
        $display("cycle %0d: reset with traffic outstanding", cycle);
        rst_n <= 1'b0;
      end
    join
    repeat ($urandom_range(3, 1)) @(posedge clk);
    reset_clients();
    expected_lines.delete();
    for (int c = 0; c < WRITE_CLIENTS; c++) next_write_addr[c] += 64'h0010_0000;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("requests=%d", requests_per_client)) requests_per_client = 60;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    rst_n = 1'b0;
    reset_clients();
    for (int c = 0; c < WRITE_CLIENTS; c++) begin
      next_write_addr[c] = WRITE_REGION + CLIENT_SPAN * c;
    end
    // Half of the first client's reads, all of the second's and the first bursts of every write
    // client fail
    if (scenario == "errors") begin
      mem.error_base  = READ_REGION + 64'h0008_0000;
      mem.error_limit = WRITE_REGION + 64'h0000_4000;
      for (int c = 1; c < WRITE_CLIENTS; c++) begin
        mem.add_error_window(WRITE_REGION + CLIENT_SPAN * c,
                             WRITE_REGION + CLIENT_SPAN * c + 64'h0000_4000);
      end
    end
    if (scenario == "short") begin
      mem.read_latency_min = 1;
      mem.read_latency_max = 20;
      mem.write_latency_min = 1;
      mem.write_latency_max = 10;
      mem.ready_percent = 95;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("cycle %0d: %s traffic, %0d requests a client", cycle, scenario, requests_per_client);

    if (scenario == "reset") begin
      reset_in_traffic(requests_per_client);
    end
    run_phase(requests_per_client);
    check_memory();
    if (scenario == "errors" && (error_responses == 0 || mem_error_pulses == 0)) begin
      fail("no error response was seen");
    end
    for (int c = 0; c < WRITE_CLIENTS; c++) begin
      if (scenario == "errors" && write_errors[c] == 0) begin
        fail($sformatf("write client %0d saw no error response", c));
      end
    end
    if (scenario != "errors" && mem_error_pulses != 0)
      fail("error pulse without an error response");
    finish_test();
  end

endmodule
