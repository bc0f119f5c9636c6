// 1R1W macro by kind
module mcx_ram_1r1w_tile
  import mcx_ram_macro_pkg::*;
#(
    parameter int unsigned KIND = Rf64x64,
    parameter int unsigned ADDR_WIDTH = 6,
    parameter int unsigned DATA_WIDTH = 64
) (
    input  logic                  clk,
    input  logic                  ren,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [DATA_WIDTH-1:0] rdata,
    input  logic                  wen,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [DATA_WIDTH-1:0] wdata
);

  // Write whole words only
  localparam logic [DATA_WIDTH-1:0] WriteMask = '1;

  case (KIND)
    Rf32x46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk(clk),
          .ren_in(ren),
          .raddr_in(raddr),
          .rdata_out(rdata),
          .wclk(clk),
          .wen_in(wen),
          .waddr_in(waddr),
          .wdata_in(wdata),
          .wmask_in(WriteMask)
      );
    end
    default:
    begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk(clk),
          .ren_in(ren),
          .raddr_in(raddr),
          .rdata_out(rdata),
          .wclk(clk),
          .wen_in(wen),
          .waddr_in(waddr),
          .wdata_in(wdata),
          .wmask_in(WriteMask)
      );
    end
  endcase

endmodule
