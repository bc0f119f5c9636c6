// RAM access counters

module mcx_access_count
  import mcx_pkg::*;
#(
    parameter int unsigned STEP_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [ACCESS_COUNTERS-1:0][STEP_W-1:0] step,

    output logic [ACCESS_COUNTERS-1:0][31:0] count
);

  logic [ACCESS_COUNTERS-1:0][STEP_W-1:0] held_step;

  // Register the steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_step <= '0;
    end else begin
      held_step <= step;
    end
  end

  // Accumulate, wrapping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int index = 0; index < ACCESS_COUNTERS; index++) begin
        count[index] <= count[index] + 32'(held_step[index]);
      end
    end
  end

endmodule
