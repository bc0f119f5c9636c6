// Round-robin arbiter testbench
module tb_mcx_arb_rr #(
    parameter int unsigned N = 6
);

  localparam int unsigned IndexWidth = N > 1 ? $clog2(N) : 1;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [IndexWidth-1:0] grant_index;

  mcx_arb_rr #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .grant(grant),
      .grant_index(grant_index)
  );

  int unsigned cycle;
  int unsigned cycles;
  int unsigned errors;
  int unsigned grants;
  int unsigned resets;
  int unsigned pointer;
  int unsigned reset_left;
  int unsigned expected_index;
  bit expected_found;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("round-robin arbiter test: N %0d, %0d cycles", N, cycles);
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    reset_left = 3;
  end

  always @(posedge clk) begin
    cycle++;

    // Reference: the first requester from the pointer on, which moves past an advanced winner
    expected_found = 1'b0;
    for (int unsigned offset = 0; offset < N; offset++) begin
      if (!expected_found && req[(pointer+offset)%N]) begin
        expected_found = 1'b1;
        expected_index = (pointer + offset) % N;
      end
    end
    if (rst_n) begin
      if (grant !== (expected_found ? N'(1) << expected_index : N'(0)) ||
          (expected_found && grant_index !== IndexWidth'(expected_index))) begin
        errors++;
        $display("ERROR cycle %0d: req %b pointer %0d gave grant %b index %0d", cycle, req,
                 pointer, grant, grant_index);
      end
      if (expected_found && advance) begin
        pointer = (expected_index + 1) % N;
        grants++;
      end
    end else begin
      pointer = 0;
    end

    // Reset in mid-traffic now and then
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= reset_left == 0;
    end else if ($urandom_range(999) == 0) begin
      resets++;
      reset_left = $urandom_range(1, 3);
      rst_n <= 1'b0;
    end

    // Requests of varied density, and advance on most cycles
    for (int unsigned position = 0; position < N; position++) begin
      req[position] <= $urandom_range(cycle % 4) == 0;
    end
    advance <= $urandom_range(3) != 0;

    if (cycle % 5000 == 0) $display("cycle %0d: %0d grants, %0d resets", cycle, grants, resets);
    if (cycle == cycles) begin
      $display("%0d grants, %0d resets, %0d errors", grants, resets, errors);
      if (errors == 0 && grants > cycles / 4) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
  end

endmodule
