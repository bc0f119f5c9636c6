// Single-port macro by kind
module mcx_ram_sp_tile
  import mcx_ram_macro_pkg::*;
#(
    parameter int unsigned KIND = Sp256x256,
    parameter int unsigned ADDR_WIDTH = 8,
    parameter int unsigned DATA_WIDTH = 256
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [DATA_WIDTH-1:0] wdata,
    output logic [DATA_WIDTH-1:0] rdata
);

  case (KIND)
    Sp128x64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    Sp2048x39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    Sp256x256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    Sp256x32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    Sp256x34: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    Sp64x21: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    Sp64x25: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    Sp64x256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
    default:
    begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
  endcase

endmodule
