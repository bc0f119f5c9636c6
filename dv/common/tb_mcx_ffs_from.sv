// Find-first-set testbench
module tb_mcx_ffs_from #(
    parameter int unsigned N = 128
);

  localparam int unsigned IndexWidth = N > 1 ? $clog2(N) : 1;
  // Vectors below this width are checked for every value and start
  localparam int unsigned ExhaustiveWidth = 8;

  logic [N-1:0] vector;
  logic [IndexWidth-1:0] start;
  logic found;
  logic [IndexWidth-1:0] index;

  mcx_ffs_from #(
      .N(N)
  ) dut (
      .vector(vector),
      .start (start),
      .found (found),
      .index (index)
  );

  int unsigned checks;
  int unsigned errors;
  int unsigned cycles;

  // Reference: walk from start and wrap
  task automatic check();
    bit expected_found;
    int unsigned expected_index;
    expected_found = 1'b0;
    expected_index = 0;
    for (int unsigned offset = 0; offset < N; offset++) begin
      int unsigned position = (int'(start) + offset) % N;
      if (!expected_found && vector[position]) begin
        expected_found = 1'b1;
        expected_index = position;
      end
    end
    checks++;
    if (found !== expected_found || (expected_found && index !== IndexWidth'(expected_index))) begin
      errors++;
      $display("ERROR: vector %h start %0d gave found %b index %0d, expected %b %0d", vector,
               start, found, index, expected_found, expected_index);
    end
  endtask

  // Random vectors of varied density, sparse ones included
  function automatic logic [N-1:0] random_vector();
    logic [N-1:0] value;
    int unsigned density;
    density = $urandom_range(4);
    value   = '0;
    for (int unsigned position = 0; position < N; position++) begin
      value[position] = density == 0 ? $urandom_range(N) == 0 : $urandom_range(density) == 0;
    end
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("find-first-set test: N %0d", N);

    if (N <= ExhaustiveWidth) begin
      for (int unsigned value = 0; value < (1 << N); value++) begin
        for (int unsigned first = 0; first < N; first++) begin
          vector = N'(value);
          start  = IndexWidth'(first);
          #1 check();
        end
      end
    end

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      vector = random_vector();
      start  = IndexWidth'($urandom_range(N - 1));
      #1 check();
      if (cycle % 5000 == 4999) $display("%0d vectors checked, %0d errors", checks, errors);
    end

    $display("%0d vectors checked, %0d errors", checks, errors);
    if (errors == 0 && checks >= cycles) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
