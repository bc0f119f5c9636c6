// Behavioral host memory on an AXI4 slave port

module tb_axi_mem
  import mcx_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    int unsigned           beat;
    longint unsigned       due;
    logic                  error;
  } burst_t;

  // Latency settings, changed by the testbench before traffic
  int unsigned read_latency_min = 200;
  int unsigned read_latency_max = 2000;
  int unsigned write_latency_min = 20;
  int unsigned write_latency_max = 400;
  int unsigned ready_percent = 80;

  // Error windows: accesses that touch [error_base, error_limit) or a window added later answer
  // SLVERR
  logic [AXI_ADDR_W-1:0] error_base = '1;
  logic [AXI_ADDR_W-1:0] error_limit = '1;
  logic [AXI_ADDR_W-1:0] window_base[$];
  logic [AXI_ADDR_W-1:0] window_limit[$];

  logic [AXI_DATA_W-1:0] lines[logic [AXI_ADDR_W-1:0]];
  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  longint unsigned now;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned format_errors;

  function automatic logic [AXI_DATA_W-1:0] line_default(logic [AXI_ADDR_W-1:0] line);
    logic [AXI_DATA_W-1:0] value;
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      value[32*w+:32] = line[37:6] * 32'h9e37_79b9 + 32'(w);
    end
    return value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek(logic [AXI_ADDR_W-1:0] address);
    logic [AXI_ADDR_W-1:0] line = address >> 6;
    return lines.exists(line) ? lines[line] : line_default(line);
  endfunction

  function automatic void poke(logic [AXI_ADDR_W-1:0] address, logic [AXI_DATA_W-1:0] value);
    lines[address>>6] = value;
  endfunction

  function automatic void poke_bytes(logic [AXI_ADDR_W-1:0] address, byte unsigned data[]);
    for (int i = 0; i < data.size(); i++) begin
      logic [AXI_DATA_W-1:0] value = peek(address + i);
      value[8*((address+i)%64)+:8] = data[i];
      poke(address + i, value);
    end
  endfunction

  function automatic byte unsigned peek_byte(logic [AXI_ADDR_W-1:0] address);
    automatic logic [AXI_DATA_W-1:0] value = peek(address);
    return value[8*(address%64)+:8];
  endfunction

  function automatic void add_error_window(logic [AXI_ADDR_W-1:0] base,
                                           logic [AXI_ADDR_W-1:0] limit);
    window_base.push_back(base);
    window_limit.push_back(limit);
  endfunction

  function automatic logic in_error(logic [AXI_ADDR_W-1:0] address, int unsigned beats);
    if (address < error_limit && address + 64 * beats > error_base) return 1'b1;
    foreach (window_base[w]) begin
      if (address < window_limit[w] && address + 64 * beats > window_base[w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // First burst of its ID in a list, so bursts of one ID stay in order
  function automatic logic first_of_id(ref burst_t list[$], int index);
    for (int i = 0; i < index; i++) begin
      if (list[i].id == list[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pick(ref burst_t list[$]);
    int eligible[$];
    for (int i = 0; i < list.size(); i++) begin
      if (list[i].due <= now && first_of_id(list, i)) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(eligible.size()-1)];
  endfunction

  task automatic drop_all();
    reads.delete();
    writes.delete();
    responses.delete();
    awready <= 1'b0;
    wready  <= 1'b0;
    arready <= 1'b0;
    rvalid  <= 1'b0;
    bvalid  <= 1'b0;
  endtask

  initial begin
    now = 0;
    drop_all();
  end

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      // The interconnect resets with the engine and forgets every transaction
      drop_all();
    end else begin
      // Read address
      if (arvalid && arready) begin
        if (arsize != 3'd6 || arburst != 2'b01) format_errors++;
        reads.push_back('{arid, araddr, int'(arlen) + 1, 0,
                        now + $urandom_range(read_latency_max, read_latency_min),
                        in_error(araddr, int'(arlen) + 1)});
      end
      arready <= $urandom_range(99) < ready_percent;

      // Read data, beats of different IDs interleaved
      if (!rvalid || rready) begin
        int index;
        index = pick(reads);
        rvalid <= 1'b0;
        if (index >= 0 && $urandom_range(99) < ready_percent) begin
          rvalid <= 1'b1;
          rid <= reads[index].id;
          rdata <= peek(reads[index].addr + 64 * reads[index].beat);
          rresp <= reads[index].error ? 2'b10 : 2'b00;
          rlast <= reads[index].beat + 1 == reads[index].beats;
          reads[index].beat++;
          if (reads[index].beat == reads[index].beats) begin
            reads.delete(index);
            reads_done++;
          end
        end
      end

      // Write address and data, data taken only behind its address
      if (awvalid && awready) begin
        if (awsize != 3'd6 || awburst != 2'b01) format_errors++;
        writes.push_back('{awid, awaddr, int'(awlen) + 1, 0, 0, in_error(awaddr, int'(awlen) + 1)});
      end
      if (wvalid && wready) begin
        logic [AXI_ADDR_W-1:0] address;
        logic [AXI_DATA_W-1:0] value;
        address = writes[0].addr + 64 * writes[0].beat;
        value   = peek(address);
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (wstrb[b]) value[8*b+:8] = wdata[8*b+:8];
        end
        if (!writes[0].error) poke(address, value);
        writes[0].beat++;
        if (wlast != (writes[0].beat == writes[0].beats)) format_errors++;
        if (wlast) begin
          automatic burst_t done = writes.pop_front();
          done.due = now + $urandom_range(write_latency_max, write_latency_min);
          responses.push_back(done);
        end
      end
      awready <= $urandom_range(99) < ready_percent;
      wready  <= writes.size() > 0 && $urandom_range(99) < ready_percent;

      // Write responses
      if (!bvalid || bready) begin
        int index;
        index = pick(responses);
        bvalid <= 1'b0;
        if (index >= 0) begin
          bvalid <= 1'b1;
          bid <= responses[index].id;
          bresp <= responses[index].error ? 2'b10 : 2'b00;
          responses.delete(index);
          writes_done++;
        end
      end
    end
  end

endmodule
