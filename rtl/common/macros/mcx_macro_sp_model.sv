// Single-port macro simulation model
module mcx_macro_sp_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    WIDTH-1:0] wd_in,
    output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] words[DEPTH];

  // Leave the output unknown after a write, so a reader that relies on it is caught in simulation
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      words[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= words[addr_in];
    end
  end

endmodule
