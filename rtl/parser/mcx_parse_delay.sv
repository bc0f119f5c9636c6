// Fixed delay line

// verilator lint_off UNUSEDSIGNAL
// A zero-depth line is a wire and reads neither clock nor reset
module mcx_parse_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1,
    parameter bit RESETTABLE = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DEPTH == 0) begin : g_wire
    assign out_data = in_data;
  end else begin : g_stages
    logic [WIDTH-1:0] stage[DEPTH];

    // Control bits are reset, data bits are not
    always_ff @(posedge clk) begin
      if (RESETTABLE && !rst_n) begin
        for (int index = 0; index < DEPTH; index++) begin
          stage[index] <= '0;
        end
      end else begin
        stage[0] <= in_data;
        for (int index = 1; index < DEPTH; index++) begin
          stage[index] <= stage[index-1];
        end
      end
    end

    assign out_data = stage[DEPTH-1];
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
