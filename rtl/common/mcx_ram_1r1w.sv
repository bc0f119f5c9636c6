// Two-port RAM, one read and one write
module mcx_ram_1r1w
  import mcx_ram_macro_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ren,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 wen,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

  // rdata holds the last read word until the next read, and a read of the word being written
  // returns the old word

  // Macro tiling, all zero when the array stays in flops
  localparam bit UseMacros = DEPTH * WIDTH > FlopBitsMax;
  localparam bit TwoPort = 1'b1;
  localparam int unsigned MacroKind = macro_pick(TwoPort, DEPTH, WIDTH);
  localparam macro_t Macro = macro_of(TwoPort, MacroKind);
  localparam int unsigned MacroDepth = UseMacros ? Macro.depth : 0;
  localparam int unsigned MacroWidth = UseMacros ? Macro.width : 0;
  localparam int unsigned MacroRows = UseMacros ? ceil_div(DEPTH, Macro.depth) : 0;
  localparam int unsigned MacroCols = UseMacros ? ceil_div(WIDTH, Macro.width) : 0;

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned RowWidth = MacroRows > 1 ? $clog2(MacroRows) : 1;
    localparam int unsigned PaddedWidth = MacroCols * MacroWidth;
    localparam int unsigned RowSlots = 2 ** RowWidth;

    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [PaddedWidth-1:0] wdata_padded;
    // verilator lint_off UNUSEDSIGNAL
    logic [PaddedWidth-1:0] rdata_rows[RowSlots];
    // verilator lint_on UNUSEDSIGNAL

    // Split the addresses into row and word
    assign macro_raddr = MacroAddrWidth'(raddr);
    assign macro_waddr = MacroAddrWidth'(waddr);
    if (MacroRows > 1) begin : g_rows
      assign read_row  = RowWidth'(raddr >> MacroAddrWidth);
      assign write_row = RowWidth'(waddr >> MacroAddrWidth);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end
    assign wdata_padded = PaddedWidth'(wdata);

    for (genvar r = 0; r < MacroRows; r++) begin : g_row
      for (genvar c = 0; c < MacroCols; c++) begin : g_col
        mcx_ram_1r1w_tile #(
            .KIND(MacroKind),
            .ADDR_WIDTH(MacroAddrWidth),
            .DATA_WIDTH(MacroWidth)
        ) u_tile (
            .clk  (clk),
            .ren  (ren && read_row == RowWidth'(r)),
            .raddr(macro_raddr),
            .rdata(rdata_rows[r][c*MacroWidth+:MacroWidth]),
            .wen  (wen && write_row == RowWidth'(r)),
            .waddr(macro_waddr),
            .wdata(wdata_padded[c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Rows past the last macro read as zero, so every row number selects a defined word
    for (genvar r = MacroRows; r < RowSlots; r++) begin : g_row_pad
      assign rdata_rows[r] = '0;
    end

    // Select the row that was read
    if (MacroRows > 1) begin : g_read_rows
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (ren) begin
          read_row_q <= read_row;
        end
      end

      assign rdata = rdata_rows[read_row_q][WIDTH-1:0];
    end else begin : g_read_one_row
      assign rdata = rdata_rows[0][WIDTH-1:0];
    end
  end else if (DEPTH == 2 ** AddrWidth) begin : g_flops
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (wen) begin
        words[waddr] <= wdata;
      end
      if (ren) begin
        rdata <= words[raddr];
      end
    end
  end else begin : g_flops_partial
    logic [WIDTH-1:0] words[DEPTH];
    logic read_in_range;
    logic write_in_range;
    logic [AddrWidth-1:0] read_word;
    logic [AddrWidth-1:0] write_word;

    // Keep addresses past the last word off the array, and read them as zero
    assign read_in_range = 32'(raddr) < DEPTH;
    assign write_in_range = 32'(waddr) < DEPTH;
    assign read_word = read_in_range ? raddr : '0;
    assign write_word = write_in_range ? waddr : '0;

    always_ff @(posedge clk) begin
      if (wen && write_in_range) begin
        words[write_word] <= wdata;
      end
      if (ren) begin
        rdata <= read_in_range ? words[read_word] : '0;
      end
    end
  end

endmodule
