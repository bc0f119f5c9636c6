// Fixed-priority arbiter testbench
module tb_mcx_arb_prio #(
    parameter int unsigned N = 8
);

  logic [N-1:0] req;
  logic [N-1:0] grant;

  mcx_arb_prio #(
      .N(N)
  ) dut (
      .req  (req),
      .grant(grant)
  );

  int unsigned checks;
  int unsigned errors;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("fixed-priority arbiter test: N %0d", N);

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      logic [N-1:0] expected;
      for (int unsigned position = 0; position < N; position++) begin
        req[position] = $urandom_range(3) == 0;
      end
      if (cycle % 7 == 0) req = '0;

      // Reference: the lowest requester alone
      expected = '0;
      for (int position = N - 1; position >= 0; position--) begin
        if (req[position]) expected = N'(1) << position;
      end

      #1 checks++;
      if (grant !== expected) begin
        errors++;
        $display("ERROR: req %b gave grant %b, expected %b", req, grant, expected);
      end
      if (cycle % 5000 == 4999) $display("%0d requests checked, %0d errors", checks, errors);
    end

    $display("%0d requests checked, %0d errors", checks, errors);
    if (errors == 0 && checks == cycles) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
