// Lane testbench helpers

package tb_lane_pkg;

  // Read one hex word through a plain vector, because Verilator drops scans into packed elements
  function automatic logic [127:0] read_word(int fd);
    logic [127:0] word;
    if ($fscanf(fd, "%h", word) != 1) word = 'x;
    return word;
  endfunction

  // Run the generator for one scenario and open its file, or return 0 with the reason
  function automatic int open_vectors(string scenario, int seed, output string reason);
    string path;
    int code;
    int fd;
    path = $sformatf("dv/tests/cases/lane/%s_%0d.txt", scenario, seed);
    code = $system(
        $sformatf(
            "python3 dv/lane/gen_vectors.py --scenario %s --seed %0d --out %s", scenario, seed, path
        )
    );
    if (code != 0) begin
      reason = $sformatf("vector generator exited with %0d", code);
      return 0;
    end
    fd = $fopen(path, "r");
    if (fd == 0) reason = {"cannot open ", path};
    return fd;
  endfunction

  function automatic void finish_test(int unsigned errors, string summary);
    if (errors == 0) begin
      $display("TEST PASSED: %s", summary);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", summary, errors);
      $fatal(1, "%0d errors", errors);
    end
  endfunction

endpackage
