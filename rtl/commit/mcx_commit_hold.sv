// RAM read data hold

module mcx_commit_hold #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             read,
    input  logic [WIDTH-1:0] rdata,
    output logic [WIDTH-1:0] data
);

  logic fresh;
  logic [WIDTH-1:0] held;

  // Take the word the cycle it arrives and keep it, because a macro output is not held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= 1'b0;
    end else begin
      fresh <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (fresh) begin
      held <= rdata;
    end
  end

  assign data = fresh ? rdata : held;

endmodule
