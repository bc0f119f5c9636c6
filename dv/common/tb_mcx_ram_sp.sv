// Single-port RAM testbench
module tb_mcx_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic clk;
  logic en;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  mcx_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  tb_ram_common #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_common (
      .clk(clk)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit read_pending;
  logic [WIDTH-1:0] read_expected;
  int unsigned step;

  initial begin
    en = 1'b0;
    u_common.check_mapping(dut.MacroDepth, dut.MacroWidth, dut.MacroRows, dut.MacroCols);
  end

  always @(posedge clk) begin
    // Check the last read
    if (read_pending) u_common.check_read(rdata, read_expected);

    // Apply this edge's access to the model; rdata holds until the next access
    if (en) read_pending = !we && written[addr];
    if (en && !we) read_expected = model[addr];
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end

    // Fill every word, read all back, then random accesses
    if (u_common.filling()) begin
      en <= 1'b1;
      we <= 1'b1;
      addr <= AddrWidth'(step);
      wdata <= u_common.random_word();
    end else if (u_common.reading_back()) begin
      en   <= 1'b1;
      we   <= 1'b0;
      addr <= AddrWidth'(DEPTH - 1 - step);
    end else begin
      en <= u_common.chance(80);
      we <= u_common.chance(50);
      addr <= u_common.random_addr(addr);
      wdata <= u_common.random_word();
    end
    step = u_common.advance(step);
  end

endmodule
