// Lane testbench helpers

package tb_lane_pkg;

  localparam int unsigned BLOCK_BYTES = 16;

  // One expected text block, with the job it belongs to
  typedef struct {
    logic [127:0] block;
    logic [4:0] bytes;
    logic last;
    int job;
  } text_t;

  // Read one hex word through a plain vector, because Verilator drops scans into packed elements
  function automatic logic [127:0] read_word(int fd);
    logic [127:0] word;
    if ($fscanf(fd, "%h", word) != 1) word = 'x;
    return word;
  endfunction

  // Run a generator for one scenario and open its file, or return 0 with the reason
  function automatic int open_vectors(string generator, string prefix, string scenario, int seed,
                                      output string reason);
    string path;
    int code;
    int fd;
    path = $sformatf("dv/tests/cases/lane/%s%s_%0d.txt", prefix, scenario, seed);
    code = $system(
        $sformatf(
            "python3 dv/lane/%s --scenario %s --seed %0d --out %s", generator, scenario, seed, path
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

  // Draw stalls and junk
  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [127:0] random_block();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Split a text into blocks
  function automatic int block_count(int bytes);
    return (bytes + BLOCK_BYTES - 1) / BLOCK_BYTES;
  endfunction

  function automatic logic [127:0] tail_mask(int bytes);
    return ~({128{1'b1}} << (8 * (BLOCK_BYTES - bytes)));
  endfunction

  // Append the expected text blocks of one job
  function automatic void expect_text(ref text_t expected[$], ref logic [127:0] block_out[$],
                                      input int job, input int first_block, input int text_bytes);
    int blocks = block_count(text_bytes);
    for (int b = 0; b < blocks; b++) begin
      text_t entry;
      entry.last  = b == blocks - 1;
      entry.bytes = entry.last ? 5'(text_bytes - BLOCK_BYTES * b) : 5'(BLOCK_BYTES);
      entry.block = block_out[first_block+b];
      entry.job   = job;
      expected.push_back(entry);
    end
  endfunction

  // Compare one text block out with the expected one, or return "" when they match
  function automatic string text_error(int index, string origin, text_t want, logic [127:0] block,
                                       logic [4:0] bytes, logic last);
    if (block === want.block && bytes === want.bytes && last === want.last) return "";
    return $sformatf(
        "text block %0d%s: got %h/%0d/%0b, want %h/%0d/%0b",
        index,
        origin,
        block,
        bytes,
        last,
        want.block,
        want.bytes,
        want.last
    );
  endfunction

endpackage
