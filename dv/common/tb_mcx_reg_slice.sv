// Register slice testbench
module tb_mcx_reg_slice #(
    parameter int unsigned WIDTH = 32
);

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  tb_stream_harness #(
      .WIDTH(WIDTH),
      .CAPACITY(2),
      .EXACT(1'b1),
      .HAS_COUNT(1'b0),
      .COUNT_WIDTH(1)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(1'b0)
  );

  mcx_reg_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

endmodule
