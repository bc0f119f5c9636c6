// Single-port RAM
module mcx_ram_sp
  import mcx_ram_macro_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // rdata holds the last read word until the next access

  // Macro tiling, all zero when the array stays in flops
  localparam bit UseMacros = DEPTH * WIDTH > FlopBitsMax;
  localparam bit TwoPort = 1'b0;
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

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [PaddedWidth-1:0] wdata_padded;
    // verilator lint_off UNUSEDSIGNAL
    logic [PaddedWidth-1:0] rdata_rows[RowSlots];
    // verilator lint_on UNUSEDSIGNAL

    // Split the address into row and word
    assign macro_addr = MacroAddrWidth'(addr);
    if (MacroRows > 1) begin : g_rows
      assign row = RowWidth'(addr >> MacroAddrWidth);
    end else begin : g_one_row
      assign row = '0;
    end
    assign wdata_padded = PaddedWidth'(wdata);

    for (genvar r = 0; r < MacroRows; r++) begin : g_row
      for (genvar c = 0; c < MacroCols; c++) begin : g_col
        mcx_ram_sp_tile #(
            .KIND(MacroKind),
            .ADDR_WIDTH(MacroAddrWidth),
            .DATA_WIDTH(MacroWidth)
        ) u_tile (
            .clk(clk),
            .en(en && row == RowWidth'(r)),
            .we(we),
            .addr(macro_addr),
            .wdata(wdata_padded[c*MacroWidth+:MacroWidth]),
            .rdata(rdata_rows[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Rows past the last macro read as zero, so every row number selects a defined word
    for (genvar r = MacroRows; r < RowSlots; r++) begin : g_row_pad
      assign rdata_rows[r] = '0;
    end

    // Select the row that was read
    if (MacroRows > 1) begin : g_read_rows
      logic [RowWidth-1:0] read_row;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign rdata = rdata_rows[read_row][WIDTH-1:0];
    end else begin : g_read_one_row
      assign rdata = rdata_rows[0][WIDTH-1:0];
    end
  end else if (DEPTH == 2 ** AddrWidth) begin : g_flops
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        words[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= words[addr];
      end
    end
  end else begin : g_flops_partial
    logic [WIDTH-1:0] words[DEPTH];
    logic in_range;
    logic [AddrWidth-1:0] word;

    // Keep addresses past the last word off the array, and read them as zero
    assign in_range = 32'(addr) < DEPTH;
    assign word = in_range ? addr : '0;

    always_ff @(posedge clk) begin
      if (en && we && in_range) begin
        words[word] <= wdata;
      end
      if (en && !we) begin
        rdata <= in_range ? words[word] : '0;
      end
    end
  end

endmodule
