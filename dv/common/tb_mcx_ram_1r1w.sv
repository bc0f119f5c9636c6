// 1R1W RAM testbench
module tb_mcx_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic clk;
  logic ren;
  logic [AddrWidth-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic wen;
  logic [AddrWidth-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  mcx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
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
  logic [AddrWidth-1:0] next_write;

  initial begin
    ren = 1'b0;
    wen = 1'b0;
    u_common.check_mapping(dut.MacroDepth, dut.MacroWidth, dut.MacroRows, dut.MacroCols);
  end

  always @(posedge clk) begin
    // Check the last read
    if (read_pending) u_common.check_read(rdata, read_expected);

    // Apply this edge's accesses to the model, the read first; rdata holds until the next read
    if (ren) read_pending = written[raddr];
    if (ren) read_expected = model[raddr];
    if (wen) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end

    // Fill every word, read all back, then random accesses
    if (u_common.filling()) begin
      ren   <= 1'b0;
      wen   <= 1'b1;
      waddr <= AddrWidth'(step);
      wdata <= u_common.random_word();
    end else if (u_common.reading_back()) begin
      ren   <= 1'b1;
      wen   <= 1'b0;
      raddr <= AddrWidth'(DEPTH - 1 - step);
    end else begin
      ren <= u_common.chance(70);
      wen <= u_common.chance(70);
      next_write = u_common.random_addr(raddr);
      case ($urandom_range(
          2
      ))
        0: raddr <= next_write;
        1: raddr <= waddr;
        default: raddr <= u_common.random_addr(raddr);
      endcase
      waddr <= next_write;
      wdata <= u_common.random_word();
    end
    step = u_common.advance(step);
  end

endmodule
