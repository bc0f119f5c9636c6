// Round-robin arbiter
module mcx_arb_rr #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = N > 1 ? $clog2(N) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [         N-1:0] req,
    input  logic                  advance,
    output logic [         N-1:0] grant,
    output logic [IndexWidth-1:0] grant_index
);

  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(N - 1);

  logic [IndexWidth-1:0] pointer;
  logic found;

  // Grant the first request at or after the pointer
  mcx_ffs_from #(
      .N(N)
  ) u_ffs (
      .vector(req),
      .start (pointer),
      .found (found),
      .index (grant_index)
  );

  assign grant = found ? N'(1) << grant_index : '0;

  // Move past the winner once the grant is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && found) begin
      pointer <= grant_index == LastIndex ? '0 : grant_index + 1'b1;
    end
  end

endmodule
