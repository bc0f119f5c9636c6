// RAM FIFO testbench
module tb_mcx_fifo_ram #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 5,
    parameter bit BYPASS = 1'b0
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  tb_stream_harness #(
      .WIDTH(WIDTH),
      .CAPACITY(DEPTH),
      .EXACT(1'b0),
      .HAS_COUNT(1'b1),
      .COUNT_WIDTH(CountWidth)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  mcx_fifo_ram #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .BYPASS(BYPASS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  // Check that a word pushed into an empty FIFO is offered in the next cycle
  logic empty_push;

  always @(posedge clk) begin
    if (BYPASS && rst_n && empty_push && !out_valid) begin
      $error("word pushed into an empty FIFO not offered in the next cycle");
    end
    empty_push <= rst_n && in_valid && in_ready && count == '0;
  end

endmodule
