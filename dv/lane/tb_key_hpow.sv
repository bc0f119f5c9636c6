// Key schedule and hash power testbench

module tb_key_hpow;

  localparam int unsigned ROUND_KEYS = 15;
  localparam int unsigned H_POWERS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned ROUNDS_128 = 10;
  localparam int unsigned ROUNDS_256 = 14;
  localparam int unsigned MULTIPLY_CYCLES = 8;

  logic clk;
  logic rst_n;

  logic expand_start;
  logic expand_aes256;
  logic [255:0] expand_key;
  logic expand_busy;
  logic expand_done;
  logic [ROUND_KEYS-1:0][127:0] round_keys;

  logic hpow_start;
  logic hpow_busy;
  logic hpow_done;
  logic [H_POWERS-1:0][127:0] h_powers;

  bit key_aes256[$];
  logic [255:0] keys[$];
  logic [ROUND_KEYS-1:0][127:0] expected_round_keys[$];
  logic [H_POWERS-1:0][127:0] expected_h_powers[$];

  int unsigned cycle;
  int unsigned errors;

  mcx_key_expand #(
      .ROUND_KEYS(ROUND_KEYS)
  ) expand (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (expand_start),
      .aes256    (expand_aes256),
      .key       (expand_key),
      .busy      (expand_busy),
      .done      (expand_done),
      .round_keys(round_keys)
  );

  mcx_hpow #(
      .ROUND_KEYS(ROUND_KEYS),
      .H_POWERS  (H_POWERS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (hpow_start),
      .aes256    (expand_aes256),
      .round_keys(round_keys),
      .busy      (hpow_busy),
      .done      (hpow_done),
      .h_powers  (h_powers)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic finish_test();
    tb_lane_pkg::finish_test(errors, $sformatf("%0d keys", keys.size()));
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      finish_test();
    end
  end

  task automatic load_vectors(int seed);
    string reason;
    string kind;
    int fd;
    int code;
    int flag;
    fd = tb_lane_pkg::open_vectors("gen_vectors.py", "", "keys", seed, reason);
    if (fd == 0) begin
      fail(reason);
      finish_test();
    end
    forever begin
      logic [255:0] key;
      logic [ROUND_KEYS-1:0][127:0] rk;
      logic [H_POWERS-1:0][127:0] hp;
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind != "X") break;
      code = $fscanf(fd, "%d %h", flag, key);
      for (int r = 0; r < ROUND_KEYS; r++) rk[r] = tb_lane_pkg::read_word(fd);
      for (int p = 0; p < H_POWERS; p++) hp[p] = tb_lane_pkg::read_word(fd);
      key_aes256.push_back(flag != 0);
      keys.push_back(key);
      expected_round_keys.push_back(rk);
      expected_h_powers.push_back(hp);
    end
    $fclose(fd);
    if (kind != "E" || keys.size() == 0) begin
      fail("vector file is incomplete");
      finish_test();
    end
  endtask

  // Start a unit and count the cycles to its done pulse
  task automatic run_expansion(int k, output int cycles);
    expand_start <= 1'b1;
    expand_aes256 <= key_aes256[k];
    expand_key <= keys[k];
    @(posedge clk);
    expand_start <= 1'b0;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!expand_done && cycles < 100);
  endtask

  task automatic compute_powers(output int cycles);
    hpow_start <= 1'b1;
    @(posedge clk);
    hpow_start <= 1'b0;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!hpow_done && cycles < 100);
  endtask

  task automatic check_key(int k);
    int cycles;
    int rounds = key_aes256[k] ? ROUNDS_256 : ROUNDS_128;

    run_expansion(k, cycles);
    if (!expand_done) fail($sformatf("key %0d: expansion never finished", k));
    for (int r = 0; r < ROUND_KEYS; r++) begin
      if (round_keys[r] !== expected_round_keys[k][r]) begin
        fail(
            $sformatf(
            "key %0d round key %0d: got %h, want %h", k, r, round_keys[r], expected_round_keys[k][r]
            ));
      end
    end

    compute_powers(cycles);
    if (!hpow_done) fail($sformatf("key %0d: powers never finished", k));
    if (cycles != rounds + MULTIPLY_CYCLES) begin
      fail($sformatf(
           "key %0d: powers took %0d cycles, want %0d", k, cycles, rounds + MULTIPLY_CYCLES));
    end
    for (int p = 0; p < H_POWERS; p++) begin
      if (h_powers[p] !== expected_h_powers[k][p]) begin
        fail($sformatf(
             "key %0d H^%0d: got %h, want %h", k, p + 1, h_powers[p], expected_h_powers[k][p]));
      end
    end
    $display("tb: key %0d (AES-%0d) checked", k, key_aes256[k] ? 256 : 128);
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    expand_start = 1'b0;
    hpow_start = 1'b0;
    seed = int'($urandom_range(999999));
    $display("tb: vector seed %0d", seed);
    load_vectors(seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    foreach (keys[k]) check_key(k);

    // Reset both units halfway through, then start again in the first cycle out of reset
    expand_start <= 1'b1;
    expand_aes256 <= key_aes256[1];
    expand_key <= keys[1];
    @(posedge clk);
    expand_start <= 1'b0;
    repeat (5) @(posedge clk);
    hpow_start <= 1'b1;
    @(posedge clk);
    hpow_start <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    repeat (2) begin
      @(posedge clk);
      if (expand_busy || hpow_busy || expand_done || hpow_done) begin
        fail("a unit is busy in reset");
      end
    end
    rst_n <= 1'b1;
    check_key(0);
    check_key(1);

    finish_test();
  end

endmodule
